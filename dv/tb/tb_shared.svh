// State that every testbench component reads
class tb_shared;
  virtual tb_fec_if bus;

  // Drivers idle and flushed while set (reset)
  bit hold;

  // Bank that new descriptors are stamped with, and the profiles whose table is the same in both
  // banks while a commit is in progress
  int active_bank;
  bit restrict_profiles;
  bit [PROFILES-1:0] stable_profiles;

  // Options of the block under test
  bit has_encoder = 1'b1;
  bit has_statistics = 1'b1;
  bit has_shortening = 1'b1;
  bit has_soft = 1'b1;
  bit has_ecc = 1'b1;

  longint unsigned last_activity;
  int errors;
  protected int reports;

  function new(virtual tb_fec_if bus);
    this.bus = bus;
  endfunction

  function void error(string message);
    errors++;
    if (reports < REPORT_LIMIT) $display("ERROR cycle %0d: %s", bus.cycle, message);
    else if (reports == REPORT_LIMIT) $display("ERROR further errors are not shown");
    reports++;
  endfunction

  function bit profile_allowed(int profile);
    return !restrict_profiles || stable_profiles[profile];
  endfunction
endclass
