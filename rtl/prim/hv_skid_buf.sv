// Two-entry register slice for a valid/ready stream.
// The output register takes a beat whenever it is empty or being read. A beat that arrives while the
// output stalls goes to the skid register, and in_ready, which is only the skid register's state,
// drops until the output moves again. Both outputs are masked during reset so that no transfer is
// offered or accepted in the first reset cycle either.
module hv_skid_buf #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic out_valid_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] skid_data_q;
  logic in_fire;
  logic out_free;

  assign in_ready  = rst_n && !skid_valid_q;
  assign out_valid = rst_n && out_valid_q;
  assign out_data  = out_data_q;

  assign in_fire   = in_valid && in_ready;
  assign out_free  = out_ready || !out_valid_q;

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_fire;
      skid_valid_q <= 1'b0;
    end else if (in_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (out_free && (skid_valid_q || in_fire)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (in_fire && !out_free) begin
      skid_data_q <= in_data;
    end
  end

endmodule
