// Codes from the entropy coder to the stream writer

interface sqb_enc_bits_if;
  import sqb_enc_pkg::*;

  logic valid;
  logic ready;
  bits_op_e op;

  // Code right-aligned, its most significant bit sent first
  logic [CODE_W-1:0] code;
  logic [CODE_LEN_W-1:0] length;

  // first_mb_in_slice with BITS_SLICE_START
  logic [MB_ADDR_W-1:0] first_mb;
  logic mb_end;

  modport coder(
      output valid,
      input ready,
      output op,
      output code,
      output length,
      output first_mb,
      output mb_end
  );
  modport stream(
      input valid,
      output ready,
      input op,
      input code,
      input length,
      input first_mb,
      input mb_end
  );
endinterface
