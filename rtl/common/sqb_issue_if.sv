// Issue stream

interface sqb_issue_if;
  import sqb_pkg::*;

  logic   valid;
  issue_t cmd;

  modport seq(output valid, output cmd);
  modport sink(input valid, input cmd);
endinterface
