rtl/host/sqb_host_tables.sv
rtl/host/sqb_host_perf.sv
rtl/host/sqb_host_regs.sv
rtl/host/sqb_job_fetch.sv
rtl/host/sqb_event_writer.sv
rtl/host/sqb_host.sv
