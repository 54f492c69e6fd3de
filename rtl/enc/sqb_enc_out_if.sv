// Stream buffer beats to the write DMA

interface sqb_enc_out_if;
  import sqb_enc_pkg::*;

  // Beats in the buffer, so that a burst starts only with all its beats present, and the frame's
  // last beat among them
  logic [$clog2(STREAM_BEATS+1)-1:0] level;
  logic final_beat;

  logic beat_valid;
  logic beat_ready;
  logic [AXI_DW-1:0] beat_data;
  logic [AXI_STRBW-1:0] beat_strb;
  logic beat_last;

  // Stream past OUT_SIZE, and the last beat of the frame handed over
  logic overflow;
  logic flushed;

  modport stream(
      output level,
      output final_beat,
      output beat_valid,
      input beat_ready,
      output beat_data,
      output beat_strb,
      output beat_last,
      output overflow,
      output flushed
  );
  modport dma(
      input level,
      input final_beat,
      input beat_valid,
      output beat_ready,
      input beat_data,
      input beat_strb,
      input beat_last,
      input overflow
  );
  modport ctrl(input overflow, input flushed);
endinterface
