// Events and state that the shell registers report
interface hv_bond_event_if;
  import hv_bond_pkg::*;

  // Framing errors written into a lane's status on the pair's last beat, one cycle each
  lane_flags_t [LANES-1:0] written;

  // Lockstep check: sticky fault, its first cycle, and the groups that differed then
  logic fault;
  logic fault_set;
  logic [LOCKSTEP_GROUPS-1:0] fault_groups;

  // Broadcast write of CTRL with CLEAR_COUNTERS, in its access phase
  logic clear_counters;

  modport status(output written);
  modport lockstep(output fault, output fault_set, output fault_groups);
  modport bridge(output clear_counters);
  modport regs(
      input written,
      input fault,
      input fault_set,
      input fault_groups,
      input clear_counters
  );
endinterface
