// APB4 completer of a register file. The register file decodes the address in the setup phase,
// and the completer registers its answer with the request, so a transfer completes with no wait
// state. A late read (a table word) takes one wait state, in which the completer takes the late
// value. Writes take effect in the access phase from the registered request.
module hv_apb_completer
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_apb_if.completer apb,
    hv_reg_access_if.completer access
);

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned STROBE_W = APB_DATA_W / 8;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_LATE_READ,
    APB_RESPOND
  } state_e;

  state_e state_q;
  logic setup;
  logic respond;
  logic request_write_q;
  logic [INDEX_W-1:0] request_index_q;
  logic [APB_DATA_W-1:0] request_data_q;
  logic [STROBE_W-1:0] request_strobe_q;
  logic request_error_q;
  logic [APB_DATA_W-1:0] read_value_q;
  logic [APB_DATA_W-1:0] byte_mask;

  logic unused_inputs;
  assign unused_inputs = ^{apb.pprot, apb.paddr[1:0]};

  // Transfer control
  assign setup = apb.psel && !apb.penable && state_q == APB_IDLE;
  assign respond = state_q == APB_RESPOND;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= APB_IDLE;
      request_write_q <= 1'b0;
      request_index_q <= '0;
      request_data_q <= '0;
      request_strobe_q <= '0;
      request_error_q <= 1'b0;
      read_value_q <= '0;
    end else begin
      case (state_q)
        APB_IDLE: begin
          if (setup) begin
            request_write_q <= apb.pwrite;
            request_index_q <= apb.paddr[APB_ADDR_W-1:2];
            request_data_q <= apb.pwdata;
            request_strobe_q <= apb.pstrb;
            request_error_q <= access.error;
            read_value_q <= apb.pwrite || access.error || access.late ? '0 : access.read_value;
            state_q <= access.late ? APB_LATE_READ : APB_RESPOND;
          end
        end
        APB_LATE_READ: begin
          read_value_q <= access.late_value;
          state_q <= APB_RESPOND;
        end
        APB_RESPOND: begin
          request_error_q <= 1'b0;
          read_value_q <= '0;
          state_q <= APB_IDLE;
        end
        default: state_q <= APB_IDLE;
      endcase
    end
  end

  // Outputs are forced low in the cycle rst_n is first sampled low.
  assign apb.pready = rst_n && respond;
  assign apb.pslverr = apb.pready && request_error_q;
  assign apb.prdata = apb.pready ? read_value_q : '0;

  // Request to the register file
  assign access.setup = setup;
  assign access.write = respond && request_write_q && !request_error_q;
  assign access.index = request_index_q;
  assign access.data = request_data_q;
  assign access.strobe = request_strobe_q;
  assign access.mask = byte_mask;

  always_comb begin
    for (int b = 0; b < STROBE_W; b++) byte_mask[b*8+:8] = {8{request_strobe_q[b]}};
  end

endmodule
