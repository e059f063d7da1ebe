// Flat-port wrapper of the two LLR lanes, the join and the status merge, wired as in the top, for
// lint, design rules and synthesis of the four units alone
module bond_lane_top
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   length_push,
    input  logic [FRAME_LEN_W-1:0] length,
    output logic [      LANES-1:0] length_room,

    input  logic [LANES-1:0]                 llr_tvalid,
    output logic [LANES-1:0]                 llr_tready,
    input  logic [LANES-1:0][LLR_SLOT_W-1:0] llr_tdata,
    input  logic [LANES-1:0]                 llr_tlast,

    input logic fault,
    output logic instance_tvalid,
    output logic [LANES-1:0][LLR_SLOT_W-1:0] instance_tdata,
    output logic instance_tlast,
    input logic [LANES-1:0] instance_tready,

    input  logic                                              dec_out_tvalid,
    input  logic                                              dec_out_tready,
    input  logic                                              dec_out_tlast,
    input  logic        [          LANES-1:0][DEC_USER_W-1:0] lane_tuser,
    output logic        [BOND_DEC_USER_W-1:0]                 dec_out_tuser,
    output lane_flags_t [          LANES-1:0]                 written
);

  hv_stream_if #(.DATA_W(LLR_SLOT_W)) llr[LANES] ();
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) framed[LANES] ();
  hv_bond_length_if lengths[LANES] ();
  hv_bond_flag_if lane_flags[LANES] ();
  hv_bond_event_if events ();

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign llr[lane].tvalid = llr_tvalid[lane];
    assign llr_tready[lane] = llr[lane].tready;
    assign llr[lane].tdata = llr_tdata[lane];
    assign llr[lane].tlast = llr_tlast[lane];
    assign llr[lane].tuser = '0;
    assign lengths[lane].push = length_push;
    assign lengths[lane].length = length;
    assign length_room[lane] = lengths[lane].room;

    hv_bond_llr_lane llr_lane (
        .clk   (clk),
        .rst_n (rst_n),
        .llr   (llr[lane]),
        .length(lengths[lane]),
        .framed(framed[lane]),
        .flags (lane_flags[lane])
    );
  end

  hv_bond_join lane_join (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane0     (framed[0]),
      .lane1     (framed[1]),
      .fault     (fault),
      .llr_tvalid(instance_tvalid),
      .llr0_tdata(instance_tdata[0]),
      .llr1_tdata(instance_tdata[1]),
      .llr_tlast (instance_tlast),
      .llr_tready(instance_tready)
  );

  hv_bond_status status_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane0_flags   (lane_flags[0]),
      .lane1_flags   (lane_flags[1]),
      .dec_out_tvalid(dec_out_tvalid),
      .dec_out_tready(dec_out_tready),
      .dec_out_tlast (dec_out_tlast),
      .lane_tuser    (lane_tuser),
      .dec_out_tuser (dec_out_tuser),
      .events        (events)
  );

  assign written = events.written;

  // The shell registers drive the rest of the event link
  assign events.fault = 1'b0;
  assign events.fault_set = 1'b0;
  assign events.fault_groups = '0;
  assign events.clear_counters = 1'b0;

  logic unused_events;
  assign unused_events = ^{events.fault, events.fault_set, events.fault_groups,
      events.clear_counters};

endmodule
