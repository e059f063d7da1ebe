// Compiled profiles of both banks and their lookup ports
module hv_profile_store
  import hv_pkg::*;
#(
    parameter bit ENCODER_EN = 1,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input clk,
    input rst_n,

    // Commit write
    input store_write,
    input [BANK_W-1:0] store_bank,
    input [PROFILE_W-1:0] store_profile,
    input store_enable,
    input profile_t store_data,

    // Lookups
    hv_table_if.provider dec_table,
    hv_table_if.provider enc_table
);

  profile_t compiled_q[BANKS][PROFILES];
  logic [BANKS-1:0][PROFILES-1:0] enabled_q;

  // Store
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int profile = 0; profile < PROFILES; profile++) begin
        if (store_write && store_bank == BANK_W'(bank) && store_profile == PROFILE_W'(profile)) begin
          compiled_q[bank][profile] <= store_data;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_q <= '0;
    end else if (store_write) begin
      enabled_q[store_bank][store_profile] <= store_enable;
    end
  end

  // Decoder lookup
  logic dec_valid_q;
  logic dec_enabled_q;
  profile_t dec_compiled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_q   <= 1'b0;
      dec_enabled_q <= 1'b0;
    end else begin
      dec_valid_q <= dec_table.request;
      if (dec_table.request) dec_enabled_q <= enabled_q[dec_table.bank][dec_table.profile];
    end
  end

  // A disabled entry answers zero, so records of invalid descriptors carry no stale data.
  always_ff @(posedge clk) begin
    if (dec_table.request) begin
      dec_compiled_q <= enabled_q[dec_table.bank][dec_table.profile]
          ? compiled_q[dec_table.bank][dec_table.profile] : '0;
    end
  end

  assign dec_table.response_valid = dec_valid_q;
  assign dec_table.enabled = dec_enabled_q;
  assign dec_table.compiled = dec_compiled_q;

  // Encoder lookup
  logic enc_request;
  logic enc_valid_q;
  logic enc_enabled_q;
  profile_t enc_compiled_q;

  assign enc_request = ENCODER_EN && enc_table.request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_valid_q   <= 1'b0;
      enc_enabled_q <= 1'b0;
    end else begin
      enc_valid_q <= enc_request;
      if (enc_request) enc_enabled_q <= enabled_q[enc_table.bank][enc_table.profile];
    end
  end

  always_ff @(posedge clk) begin
    if (enc_request) begin
      enc_compiled_q <= enabled_q[enc_table.bank][enc_table.profile]
          ? compiled_q[enc_table.bank][enc_table.profile] : '0;
    end
  end

  assign enc_table.response_valid = enc_valid_q;
  assign enc_table.enabled = enc_enabled_q;
  assign enc_table.compiled = enc_compiled_q;

endmodule
