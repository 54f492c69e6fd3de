// Fetch progress between frame control and one fetcher

interface sqb_enc_fetch_if;
  import sqb_enc_pkg::*;

  // Macroblock that mode decision takes next, and its handover
  mb_pos_t pos;
  logic take;
  logic retire;

  // Fetched data for pos is in the buffer
  logic present;

  modport ctrl(output pos, output take, output retire, input present);
  modport fetch(input pos, input take, input retire, output present);
endinterface
