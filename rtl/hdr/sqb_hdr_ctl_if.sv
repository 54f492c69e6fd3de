// Control and status between the host port and frame control

interface sqb_hdr_ctl_if;
  import sqb_hdr_pkg::*;

  // Requests
  logic enable;
  logic abort;
  logic resume;

  // State
  logic busy;
  logic halted;
  logic aborting;
  logic run_valid;
  logic run_bank;

  // Frame ends
  logic done;
  logic [15:0] done_id;
  logic error;
  stream_e error_stream;
  logic [1:0] error_resp;
  logic [15:0] error_id;
  logic abort_done;

  // Performance counters of the running or last frame
  logic [COUNT_W-1:0] perf_cycles;
  logic [READ_STREAMS-1:0][COUNT_W-1:0] perf_wait_stream;
  logic [COUNT_W-1:0] perf_wait_out;

  modport regs(
      output enable,
      output abort,
      output resume,
      input busy,
      input halted,
      input aborting,
      input run_valid,
      input run_bank,
      input done,
      input done_id,
      input error,
      input error_stream,
      input error_resp,
      input error_id,
      input abort_done,
      input perf_cycles,
      input perf_wait_stream,
      input perf_wait_out
  );
  modport ctrl(
      input enable,
      input abort,
      input resume,
      output busy,
      output halted,
      output aborting,
      output run_valid,
      output run_bank,
      output done,
      output done_id,
      output error,
      output error_stream,
      output error_resp,
      output error_id,
      output abort_done,
      output perf_cycles,
      output perf_wait_stream,
      output perf_wait_out
  );
endinterface
