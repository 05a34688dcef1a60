// Verdicts of the tracker and the snoop unit on the DAT-in flit in the buffer's input register.
interface lhn_datin_if;

  // WRITEDATA: the tracker waits for it from its sender
  logic wd_expected;
  logic wd_operand;  // an Atomic's operand, not stored

  // SNPRESPDATA: the snoop unit waits for it from its sender
  logic sdata_expected;

  modport tracker(output wd_expected, output wd_operand);

  modport snoop(output sdata_expected);

  modport buffer(input wd_expected, input wd_operand, input sdata_expected);
endinterface
