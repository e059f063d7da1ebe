// Frame length of every forked decoder descriptor, pushed into a lane's length FIFO
interface hv_bond_length_if;
  import hv_pkg::*;

  logic push;
  logic [FRAME_LEN_W-1:0] length;
  logic room;

  modport fork_side(output push, output length, input room);
  modport lane(input push, input length, output room);
endinterface
