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

Last full runs
--------------

Two full runs of ``.ci/run`` were made on the final tree of this release
work, each in a fresh clone with an empty HOME on an 8-core machine with
eight jobs, while other work loaded the machine. The first (commit
``ae55839``) passed every step but the coverage step, which failed on stale
names in one encoder cover binding and on the shared frame queue, which the
BNN builds carry but never instantiate. The second (commit ``4098072``),
with both mended, passed every step. The CPU time of the same steps moved
by up to 40 % between the runs with the load of the machine.

=====================  ============================================  ==========  ==========
Step                   Result of the second run                      First CPU   Second CPU
=====================  ============================================  ==========  ==========
``make lint``          clean on all nine builds                      25 s        39 s
``make test``          926 test cases passed, none failed            3,000 s     4,210 s
``make elab``          passes for the three default builds           2 s         2 s
``make mutants``       90 of 90 rows as their tables state           1,600 s     1,824 s
``make formal``        34 of 34 proofs and cover runs passed         1,288 s     1,275 s
``make coverage``      figures and plans of all three blocks met     4,655 s     4,438 s
=====================  ============================================  ==========  ==========

The first run took 44 minutes of wall time and 176 minutes of CPU time, and
the second 47 minutes and 197 minutes. On two cores the second run's CPU
time needs at least 99 minutes.
