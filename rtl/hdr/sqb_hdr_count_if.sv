// Input sample counts

interface sqb_hdr_count_if;
  logic valid;
  logic saturated;
  logic dark;

  modport merge(output valid, output saturated, output dark);
  modport stats(input valid, input saturated, input dark);
endinterface
