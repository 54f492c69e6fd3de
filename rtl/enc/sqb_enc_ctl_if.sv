// Host port and frame control

interface sqb_enc_ctl_if;
  import sqb_enc_pkg::*;

  // Commands
  logic enable;
  logic abort;
  logic resume;

  // State
  logic busy;
  logic halted;
  logic aborting;

  // Frame events
  logic frame_start;
  logic frame_done;
  logic abort_done;
  logic [15:0] frame_id;

  // Captured error
  logic frame_error;
  stream_e error_stream;
  logic [1:0] error_resp;
  logic error_overflow;
  logic [MB_ADDR_W-1:0] error_mb;

  // Counter events
  logic wait_fetch;

  modport regs(
      output enable,
      output abort,
      output resume,
      input busy,
      input halted,
      input aborting,
      input frame_start,
      input frame_done,
      input abort_done,
      input frame_id,
      input frame_error,
      input error_stream,
      input error_resp,
      input error_overflow,
      input error_mb,
      input wait_fetch
  );
  modport ctrl(
      input enable,
      input abort,
      input resume,
      output busy,
      output halted,
      output aborting,
      output frame_start,
      output frame_done,
      output abort_done,
      output frame_id,
      output frame_error,
      output error_stream,
      output error_resp,
      output error_overflow,
      output error_mb,
      output wait_fetch
  );
endinterface
