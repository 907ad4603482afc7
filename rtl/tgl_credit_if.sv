// Result buffer credits returned by egress to RE ingress.
interface tgl_credit_if;
  logic give;  // one RE slot of the result buffer is free again

  modport egress(output give);
  modport ingress(input give);
endinterface
