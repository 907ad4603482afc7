// Read port of one client into the job table.
interface tgl_job_if;
  import tgl_pkg::*;

  logic                   valid;  // a job is queued at the client's pointer
  logic      [SLOT_W-1:0] slot;
  job_desc_t              desc;
  logic                   advance;  // client is done with the job at its pointer

  modport server(output valid, output slot, output desc, input advance);
  modport client(input valid, input slot, input desc, output advance);
  modport monitor(input valid, input slot, input desc, input advance);
endinterface
