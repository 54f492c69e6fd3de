// Sequencer weight and threshold slots

module sqb_seq_slots
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   clear,
    input logic   hold,
    input logic   layer_start,
    input layer_t current_cfg,
    input logic   current_valid,
    input layer_t next_cfg,
    input logic   next_valid,

    input logic   issue_valid,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t issue_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    sqb_wload_if.seq wload,
    sqb_wload_if.seq tload,

    output logic [1:0] slot_ok,
    output logic [1:0] slot_free
);
  localparam int unsigned GROUP_BYTES_SHIFT = $clog2(LANES * VEC_BITS / 8);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_LOADING,
    SLOT_READY,
    SLOT_IN_USE
  } slot_state_e;

  // Which layer context the loader walks: the running one, the decoded one
  // behind it, or one not decoded yet.
  typedef enum logic [1:0] {
    WALK_CURRENT,
    WALK_NEXT,
    WALK_BEYOND
  } walk_e;

  slot_state_e state[2];
  logic [1:0] weight_loaded;
  logic [1:0] thr_loaded;
  logic [1:0] weight_released;
  logic [1:0] thr_released;
  logic [1:0] issued_last;

  walk_e walk;
  logic walk_fresh;
  logic [GRP_W-1:0] walk_group;
  logic [GRP_W-1:0] walk_group_max;
  logic [31:0] walk_addr;
  logic [31:0] walk_bytes;
  logic [THR_AW-1:0] walk_thr;
  logic [CHUNK_W-1:0] walk_rows;
  logic load_slot;
  logic weight_pending;
  logic thr_pending;

  walk_e walk_after;
  logic target_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  layer_t target_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic launch;
  logic weight_accept;
  logic thr_accept;
  logic load_done;

  assign target_valid = (walk == WALK_CURRENT) ? current_valid :
      (walk == WALK_NEXT) ? next_valid : 1'b0;
  assign target_cfg = (walk == WALK_CURRENT) ? current_cfg : next_cfg;

  assign weight_accept = wload.valid && wload.ready;
  assign thr_accept = tload.valid && tload.ready;
  assign launch = !hold && !walk_fresh && target_valid && !weight_pending && !thr_pending &&
      (state[load_slot] == SLOT_FREE);
  assign load_done = (weight_pending || thr_pending) &&
      (!weight_pending || weight_accept) && (!thr_pending || thr_accept);

  function automatic walk_e shift_walk(input walk_e position, input logic shift);
    if (!shift) return position;
    return (position == WALK_BEYOND) ? WALK_NEXT : WALK_CURRENT;
  endfunction

  always_comb begin
    walk_after = walk;
    if (load_done && walk_group == walk_group_max) begin
      walk_after = (walk == WALK_CURRENT) ? WALK_NEXT : WALK_BEYOND;
    end
  end

  // Walk the groups of each layer in issue order
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk <= WALK_NEXT;
      walk_fresh <= 1'b1;
      load_slot <= 1'b0;
    end else begin
      if (walk_fresh && target_valid) begin
        walk_fresh <= 1'b0;
      end else if (load_done) begin
        load_slot <= !load_slot;
        if (walk_group == walk_group_max) begin
          walk_fresh <= 1'b1;
        end
      end

      walk <= shift_walk(walk_after, layer_start);
    end
  end

  // Group address and threshold base
  always_ff @(posedge clk) begin
    if (walk_fresh && target_valid) begin
      walk_group <= '0;
      walk_group_max <= target_cfg.groups - 1'b1;
      walk_addr <= target_cfg.wt_addr;
      walk_bytes <= 32'(target_cfg.chunks) << GROUP_BYTES_SHIFT;
      walk_thr <= target_cfg.thr;
      walk_rows <= target_cfg.chunks;
    end else if (load_done) begin
      walk_group <= walk_group + 1'b1;
      walk_addr  <= walk_addr + walk_bytes;
      walk_thr   <= walk_thr + THR_AW'(LANES);
    end
  end

  // Load requests
  always_ff @(posedge clk) begin
    if (!rst_n || clear || hold) begin
      weight_pending <= 1'b0;
      thr_pending <= 1'b0;
    end else if (launch) begin
      weight_pending <= 1'b1;
      thr_pending <= 1'b1;
    end else begin
      if (weight_accept) weight_pending <= 1'b0;
      if (thr_accept) thr_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      wload.slot <= load_slot;
      wload.addr <= walk_addr;
      wload.rows <= walk_rows;
      tload.slot <= load_slot;
      tload.thr  <= walk_thr;
    end
  end

  assign wload.valid = weight_pending;
  assign wload.thr   = '0;
  assign tload.valid = thr_pending;
  assign tload.addr  = '0;
  assign tload.rows  = '0;

  // Slot states
  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic weight_done;
    logic thr_done;
    logic weight_free;
    logic thr_free;
    logic take;
    logic load_track;

    assign weight_done = weight_loaded[s] || wload.loaded[s];
    assign thr_done = thr_loaded[s] || tload.loaded[s];
    assign weight_free = weight_released[s] || wload.released[s];
    assign thr_free = thr_released[s] || tload.released[s];
    assign take = issue_valid && (issue_cmd.slot == 1'(s));
    assign load_track = (state[s] == SLOT_LOADING) ||
        ((state[s] == SLOT_FREE) && launch && (load_slot == 1'(s)));

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        state[s] <= SLOT_FREE;
        weight_loaded[s] <= 1'b0;
        thr_loaded[s] <= 1'b0;
        weight_released[s] <= 1'b0;
        thr_released[s] <= 1'b0;
        issued_last[s] <= 1'b0;
      end else begin
        unique case (state[s])
          SLOT_FREE: begin
            if (launch && load_slot == 1'(s)) begin
              state[s] <= SLOT_LOADING;
            end
          end
          SLOT_LOADING: begin
            if (weight_done && thr_done) begin
              state[s] <= SLOT_READY;
            end
          end
          SLOT_READY: begin
            if (take) begin
              state[s] <= SLOT_IN_USE;
              weight_released[s] <= 1'b0;
              thr_released[s] <= 1'b0;
              issued_last[s] <= issue_cmd.group_last;
            end
          end
          SLOT_IN_USE: begin
            weight_released[s] <= weight_free;
            thr_released[s] <= thr_free;
            if (take && issue_cmd.group_last) begin
              issued_last[s] <= 1'b1;
            end
            if (weight_free && thr_free) begin
              state[s] <= SLOT_FREE;
              issued_last[s] <= 1'b0;
            end
          end
          default: state[s] <= SLOT_FREE;
        endcase

        // Clear the load flags at launch and follow the loads while loading
        if (load_track) begin
          weight_loaded[s] <= (state[s] == SLOT_LOADING) && weight_done;
          thr_loaded[s] <= (state[s] == SLOT_LOADING) && thr_done;
        end
      end
    end

    assign slot_ok[s] = (state[s] == SLOT_READY) || ((state[s] == SLOT_IN_USE) && !issued_last[s]);
    assign slot_free[s] = (state[s] == SLOT_FREE);
  end
endmodule
