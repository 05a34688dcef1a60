// BUILD IDENTIFICATION
localparam logic [11:0] REG_CONFIG = 12'h0C0;
localparam logic [11:0] REG_VERSION = 12'h0C4;
localparam int RELEASE_MAJOR = 1;
localparam int RELEASE_MINOR = 0;

task automatic expect_identity(logic [11:0] addr, logic [31:0] due, string what);
  logic [31:0] value;
  bit error;
  apb_access(0, addr, '0, value, error);
  check(!error, $sformatf("%s: read of %s got PSLVERR", what, reg_name(addr)));
  check(value == due, $sformatf("%s: %s reads %h, %h due", what, reg_name(addr), value, due));
endtask

// A write to either register must be refused and leave it unchanged.
task automatic write_identity(logic [11:0] addr, logic [31:0] data, logic [31:0] due);
  logic [31:0] value;
  bit error;
  apb_access(1, addr, data, value, error);
  check(error, $sformatf("write of %h to read-only %s without PSLVERR", data, reg_name(addr)));
  check(value == 0, $sformatf("write to %s: PRDATA %h in the access cycle", reg_name(addr), value));
  expect_identity(addr, due, $sformatf("after writing %h", data));
endtask

// The expected values come from the plusargs that choose the testbench build
// and from the release number, never from the RTL parameters.
task automatic t_config_registers();
  int sets = 0;
  int agents = 32;
  int trackers = 128;
  int sets_log2 = 0;
  logic [31:0] config_due;
  logic [31:0] version_due;
  logic [31:0] patterns[3];

  if (!$value$plusargs("sets=%d", sets)) tb_error("config_registers names no +sets");
  void'($value$plusargs("agents=%d", agents));
  void'($value$plusargs("trackers=%d", trackers));
  while (sets_log2 < 31 && (1 << sets_log2) < sets) sets_log2++;
  check((1 << sets_log2) == sets, $sformatf("+sets=%0d is not a power of two", sets));
  config_due  = {8'd0, 8'(trackers), 2'd0, 6'(agents), 4'd0, 4'(sets_log2)};
  version_due = {16'd0, 8'(RELEASE_MAJOR), 8'(RELEASE_MINOR)};
  $display("config: %0d sets, %0d agents, %0d trackers, CONFIG %h and VERSION %h due", sets,
           agents, trackers, config_due, version_due);

  // after the reset at the start
  expect_identity(REG_CONFIG, config_due, "after reset");
  expect_identity(REG_VERSION, version_due, "after reset");

  // refused writes
  patterns = '{32'hFFFF_FFFF, 32'h0000_0000, ~config_due};
  foreach (patterns[i]) begin
    write_identity(REG_CONFIG, patterns[i], config_due);
    write_identity(REG_VERSION, patterns[i] ^ 32'h0000_0100, version_due);
  end

  // traffic and a second reset leave both alone
  do_request(1, REQ_READ_SHARED, plain_line(31));
  do_request(NUM_AGENTS - 1, REQ_READ_UNIQUE, plain_line(32));
  expect_identity(REG_CONFIG, config_due, "after requests");
  expect_identity(REG_VERSION, version_due, "after requests");
  reset_all();
  wait_credits();
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  expect_identity(REG_CONFIG, config_due, "after a second reset");
  expect_identity(REG_VERSION, version_due, "after a second reset");
  do_request(0, REQ_READ_SHARED, plain_line(33));
endtask
