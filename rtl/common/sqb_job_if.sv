// Jobs from the host port and events back

interface sqb_job_if;
  import sqb_pkg::*;

  logic job_valid;
  logic job_ready;
  job_t job;
  logic evt_valid;
  logic evt_ready;
  logic [29:0] evt_data;
  logic evt_space;

  modport host(
      output job_valid,
      output job,
      input job_ready,
      input evt_valid,
      input evt_data,
      output evt_ready,
      output evt_space
  );
  modport seq(
      input job_valid,
      input job,
      output job_ready,
      output evt_valid,
      output evt_data,
      input evt_ready,
      input evt_space
  );
endinterface
