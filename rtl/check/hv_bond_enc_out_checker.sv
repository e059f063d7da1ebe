// Assertions bound to hv_bond_enc_out
module hv_bond_enc_out_checker
  import hv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    coded_tvalid,
    input logic                    coded_tready,
    input logic                    take,
    input logic                    room,
    input logic                    push,
    input logic                    full,
    input logic                    empty,
    input logic                    port_tvalid,
    input logic                    port_tready,
    input logic [SLOT_SYMBOLS-1:0] port_tdata,
    input logic                    port_tlast,
    input logic [  ENC_USER_W-1:0] port_tuser
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  controls_known :
  assert property (!$isunknown({coded_tvalid, coded_tready, take, room, push, full, port_tvalid}))
  else $error("unknown coded-output control");

  // Instance side
  no_push_when_full :
  assert property (push |-> !full)
  else $error("coded slot pushed into a full output FIFO");

  take_needs_room :
  assert property (take |-> room)
  else $error("coded slots taken while this lane's FIFO has no room");

  ready_is_take :
  assert property (coded_tready == take)
  else $error("instance tready differs from the lanes' common take");

  // Port side
  valid_from_fifo :
  assert property (port_tvalid == !empty)
  else $error("enc_out tvalid disagrees with the FIFO");

  port_holds :
  assert property (port_tvalid && !port_tready |=> port_tvalid && $stable(
      {port_tdata, port_tlast, port_tuser}
  ))
  else $error("enc_out slot dropped or changed before its transfer");

  // Reset and tlast are checked on the current value, without the default disable
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !port_tvalid)
  else $error("enc_out tvalid high in reset");

  last_with_valid :
  assert property (disable iff (1'b0) !port_tlast || port_tvalid)
  else $error("enc_out tlast high without tvalid");

endmodule
