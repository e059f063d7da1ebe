// Simulation model of the ASAP7 register file fakeregfile_32x46
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] storage[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro's output is not defined after a cycle without a read, so the model makes it unknown
  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? storage[raddr_in] : 'x;
  end

endmodule
