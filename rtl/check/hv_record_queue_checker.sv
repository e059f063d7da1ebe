// Assertions bound to hv_record_queue
module hv_record_queue_checker
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic depart,
    input logic finish,
    input logic free,
    input logic [RECORD_QUEUE-1:0] held,
    input logic [RECORD_QUEUE-1:0] departed,
    input logic [RECORD_QUEUE-1:0] finished,
    input record_index_t oldest,
    input record_index_t next_free,
    input record_index_t departing,
    input record_index_t finishing
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like everything else, so the edge that ends it is not checked
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  no_overflow :
  assert property (push |-> !held[next_free] || (free && oldest == next_free))
  else $error("frame record queue overflow, %0d records held", $countones(held));

  depart_held :
  assert property (depart |-> held[departing] && !departed[departing])
  else $error("first slot left without a held frame record");

  finish_held :
  assert property (finish |-> held[finishing] && !finished[finishing])
  else $error("last write-back of a frame without a held frame record");

  // Departures and finishes run behind the pushes
  depart_in_order :
  assert property (depart && departing != oldest |-> departed[oldest])
  else $error("frame record %0d departed before record %0d", departing, oldest);

endmodule
