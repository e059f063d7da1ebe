// Stand-in for one instance's APB completer: a word memory with the instance's wait states
module tb_apb_completer
  import hv_pkg::*;
  import tb_bond_shell_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic clk,
    input logic rst_n,

    hv_apb_if.completer apb,

    // Answer every write with PSLVERR and no effect, as a locked table bank does
    input logic refuse_writes,
    // One more wait state on every transfer, which breaks lockstep
    input logic extra_wait,
    // pready held low, as by a force on the instance's pin. The access still takes effect.
    input logic ready_held_low,

    // The access being completed, in the cycle of pready
    output access_t seen
);

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    RESPOND
  } state_e;

  state_e state_q;
  int unsigned waits_q;
  access_t request_q;
  logic error_q;
  logic [APB_DATA_W-1:0] read_value_q;
  // Words written so far; the others hold their initial contents
  logic [APB_DATA_W-1:0] memory[int unsigned];
  logic [APB_DATA_W-1:0] byte_mask;
  int unsigned waits;
  logic ready;
  logic answered_q;

  function automatic logic [APB_DATA_W-1:0] stored_word(int unsigned index);
    return memory.exists(index) ? memory[index] : initial_word(LANE, index);
  endfunction

  always_comb begin
    for (int b = 0; b < 4; b++) byte_mask[b*8+:8] = {8{request_q.strobe[b]}};
  end

  assign waits = int'(!apb.pwrite && table_offset(apb.paddr)) + int'(extra_wait);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      waits_q <= 0;
      request_q <= '0;
      error_q <= 1'b0;
      read_value_q <= '0;
    end else begin
      case (state_q)
        IDLE: begin
          if (apb.psel && !apb.penable) begin
            request_q <= '{
                valid: 1'b1,
                write: apb.pwrite,
                address: apb.paddr,
                data: apb.pwdata,
                strobe: apb.pstrb
            };
            error_q <= !instance_mapped(apb.paddr) || (apb.pwrite && refuse_writes);
            read_value_q <= apb.pwrite || !instance_mapped(
                apb.paddr
            ) ? '0 : stored_word(
                word_index(apb.paddr)
            );
            waits_q <= waits;
            state_q <= waits == 0 ? RESPOND : WAIT;
          end
        end
        WAIT: begin
          waits_q <= waits_q - 1;
          if (waits_q == 1) state_q <= RESPOND;
        end
        default: begin
          if (request_q.write && !error_q) begin
            memory[word_index(request_q.address)] = (stored_word(word_index(request_q.address))
                                                     & ~byte_mask) | (request_q.data & byte_mask);
          end
          state_q <= IDLE;
        end
      endcase
    end
  end

  // An access answered on the link must not be shown again in the next cycle
  always @(posedge clk) begin
    if (rst_n && answered_q && apb.psel && apb.penable) begin
      $error("lane %0d shown an access that it has answered", LANE);
    end
    answered_q <= rst_n && apb.pready && apb.psel && apb.penable;
  end

  assign ready = rst_n && state_q == RESPOND;
  assign apb.pready = ready && !ready_held_low;
  assign apb.pslverr = ready && error_q;
  assign apb.prdata = ready ? read_value_q : '0;
  assign seen = ready ? request_q : '0;

  logic unused_inputs;
  assign unused_inputs = ^apb.pprot;

endmodule
