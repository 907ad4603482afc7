// Soft reset sequencing from the register file to the datapath.
interface tgl_ctl_if;
  logic dp_reset;  // synchronous datapath reset
  logic flush;  // input streams accept and drop every beat
  logic drain_req;  // egress finishes its presented beat and closes the open packet
  logic drain_done;

  modport regs(output dp_reset, output flush, output drain_req, input drain_done);
  modport unit(input dp_reset, input flush, input drain_req);
  modport egress(input dp_reset, input flush, input drain_req, output drain_done);
endinterface
