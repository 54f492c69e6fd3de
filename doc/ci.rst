Continuous integration
======================

``.ci/run`` installs the Debian and Python packages that the flow needs,
checks that every tool is on the path, and runs six make targets over all
three blocks. It prints the wall time and the CPU time (user and system,
with every child process) of each step, and both totals at the end of the
run. Any failed test, proof or mutant row fails the run, and so does a
check that cannot run.

Steps
-----

Each step runs as many jobs at once as the process has cores, or
``SQB_JOBS`` if you set it. The entries, mutant rows and proofs of every
selected block share one pool, so no block waits for the last job of
another. On Verilator, the entries with the same sources, defines and
options share one model, and ccache compiles the Verilator runtime once per
run.

=====================  ======================================================================
Step                   Runs
=====================  ======================================================================
``make lint``          Verilator ``-Wall`` and slang on the five BNN, two HDR and two encoder
                       builds.
``make test``          The per-landing tier of each block's suite on the simulator: unit and
                       top-level tests, the model tests and the target measurements.
``make elab``          The structural checks of the three default builds.
``make mutants``       Every row of the three mutant tables against its test, after one run
                       of each such test without a mutant. Rows proved equivalent run their
                       proof instead.
``make formal``        Every proof and cover run of the three blocks.
``make coverage``      Each block's per-landing suite on Verilator with line and branch
                       coverage, checked against that block's figures, exclusions and plan.
=====================  ======================================================================

Last full run
-------------

The last full run of ``.ci/run`` was made on commit ``9d1e864``, in a fresh
clone with an empty HOME on an 8-core machine with eight jobs, while no
layout or other test ran. It passed every step.

=====================  ============================================  ==========  ==========
Step                   Result                                        Wall        CPU
=====================  ============================================  ==========  ==========
``make lint``          clean on all nine builds                      18 s        18 s
``make test``          952 test cases passed, none failed            717 s       3,421 s
``make elab``          passes for the three default builds           1 s         1 s
``make mutants``       91 of 91 rows as their tables state           361 s       1,489 s
``make formal``        34 of 34 proofs and cover runs passed         212 s       1,137 s
``make coverage``      figures and plans of all three blocks met     818 s       4,203 s
=====================  ============================================  ==========  ==========

The run took 36 minutes of wall time and 171 minutes of CPU time, so on two
cores it needs at least 86 minutes. The same steps took 116 minutes of CPU
time in the run before, made in an earlier session, where the
proofs, which did not change between the two runs, took 716 s.
