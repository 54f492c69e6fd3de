// Host control and sequencer status

interface sqb_ctrl_if;
  import sqb_pkg::*;

  logic enable;
  logic abort;
  logic quiesce;
  logic [31:0] wt_base;
  logic signed [15:0] cand_thresh;
  logic busy;
  logic halted;
  logic frame_open;
  logic perf_start;
  logic perf_run;
  logic perf_issue;
  logic [STALL_CAUSES-1:0] perf_stall;
  logic perf_layer_end;
  logic [5:0] perf_layer_index;
  logic [31:0] perf_layer_cycles;
  logic perf_gap_valid;
  logic [31:0] perf_gap;
  logic axi_idle;

  modport host(
      output enable,
      output abort,
      output quiesce,
      output wt_base,
      output cand_thresh,
      input busy,
      input halted,
      input frame_open,
      input perf_start,
      input perf_run,
      input perf_issue,
      input perf_stall,
      input perf_layer_end,
      input perf_layer_index,
      input perf_layer_cycles,
      input perf_gap_valid,
      input perf_gap,
      input axi_idle
  );
  modport seq(
      input enable,
      input abort,
      input quiesce,
      input wt_base,
      input frame_open,
      output busy,
      output halted,
      output perf_start,
      output perf_run,
      output perf_issue,
      output perf_stall,
      output perf_layer_end,
      output perf_layer_index,
      output perf_layer_cycles,
      output perf_gap_valid,
      output perf_gap
  );
  modport post(input cand_thresh, output frame_open);
  modport dma(input quiesce, output axi_idle);
endinterface
