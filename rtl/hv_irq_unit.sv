// Interrupt status and enable registers of a register file. A source sets its status bit, and a
// write of 1 under its byte strobe clears it in the access phase. Enables of absent sources read
// 0 and cannot be set. irq is registered from the next status and enables, so it changes in the
// same cycle as they do.
module hv_irq_unit
  import hv_pkg::*;
#(
    parameter int unsigned SOURCES = 1,
    parameter logic [APB_ADDR_W-1:2] STATUS_INDEX = '0,
    parameter logic [APB_ADDR_W-1:2] ENABLE_INDEX = '1,
    parameter logic [SOURCES-1:0] PRESENT = '1,
    parameter logic [SOURCES-1:0] ENABLE_RESET = '0
) (
    input logic clk,
    input logic rst_n,

    hv_reg_access_if.target access,
    hv_irq_if.unit interrupts
);

  // Write data in the bytes under their strobes, the old value elsewhere
  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_value,
                                                        logic [APB_DATA_W-1:0] new_value,
                                                        logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic [SOURCES-1:0] clear;
  logic [SOURCES-1:0] status_q;
  logic [SOURCES-1:0] status_d;
  logic [SOURCES-1:0] enable_q;
  logic [SOURCES-1:0] enable_d;
  logic irq_q;

  always_comb begin
    clear = '0;
    enable_d = enable_q;
    if (access.write && access.index == STATUS_INDEX) begin
      clear = access.data[SOURCES-1:0] & access.mask[SOURCES-1:0];
    end
    if (access.write && access.index == ENABLE_INDEX) begin
      enable_d = PRESENT & SOURCES'(merge_bytes(APB_DATA_W'(enable_q), access.data, access.mask));
    end
  end

  // A source firing in the cycle of its W1C write keeps its bit set.
  assign status_d = (status_q & ~clear) | interrupts.set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= ENABLE_RESET;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_d;
      enable_q <= enable_d;
      irq_q <= |(status_d & enable_d);
    end
  end

  // Outputs are forced low in the cycle rst_n is first sampled low.
  assign interrupts.status = status_q;
  assign interrupts.enable = enable_q;
  assign interrupts.irq = rst_n && irq_q;

endmodule
