// Framing errors of each pair, from a lane's framer to the status merge in pair order
interface hv_bond_flag_if;
  import hv_bond_pkg::*;

  logic push;
  lane_flags_t flags;
  logic room;

  modport lane(output push, output flags, input room);
  modport status(input push, input flags, output room);
endinterface
