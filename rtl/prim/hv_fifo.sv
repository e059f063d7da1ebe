// Synchronous first-word fall-through FIFO of any depth from two up.
// Small FIFOs keep their entries in flops and show the head straight from the array. Large ones keep
// them in hv_ram_1r1w behind a two-entry output buffer: a push goes straight to the buffer while the
// RAM is empty and the buffer has room, and otherwise the RAM is read ahead whenever the buffer, with
// the read in flight, would hold fewer than two. That keeps the head valid whenever count is nonzero
// and sustains a push and a pop every cycle.
module hv_fifo
  import hv_prim_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    input  logic                   pop,
    output logic [      WIDTH-1:0] pop_data,
    output logic                   full,
    output logic                   empty,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_ARRAY_MAX_BITS && DEPTH >= 3;
  // The RAM has one spare word, so its write never lands on the word being read
  localparam int unsigned STORE_DEPTH = USE_RAM ? DEPTH - 1 : DEPTH;
  localparam int unsigned POINTER_WIDTH = $clog2(STORE_DEPTH);

  function automatic logic [POINTER_WIDTH-1:0] next_pointer(logic [POINTER_WIDTH-1:0] pointer);
    return pointer == POINTER_WIDTH'(STORE_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // Handshake
  logic push_accepted;
  logic pop_accepted;

  assign pop_accepted = pop && !empty;
  assign push_accepted = push && (!full || pop_accepted);

  assign full = count == COUNT_WIDTH'(DEPTH);
  assign empty = count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + COUNT_WIDTH'(push_accepted) - COUNT_WIDTH'(pop_accepted);
    end
  end

  // Storage
  logic store_write;
  logic store_read;
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      if (store_write) begin
        write_pointer <= next_pointer(write_pointer);
      end
      if (store_read) begin
        read_pointer <= next_pointer(read_pointer);
      end
    end
  end

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] storage[DEPTH];

    assign store_write = push_accepted;
    assign store_read  = pop_accepted;

    always_ff @(posedge clk) begin
      if (store_write) begin
        storage[write_pointer] <= push_data;
      end
    end

    // Pointer values past DEPTH read zero, so the read select is defined for every value
    localparam int unsigned ROWS = 2 ** POINTER_WIDTH;

    logic [WIDTH-1:0] row_data[ROWS];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (row < DEPTH) begin : g_stored
        assign row_data[row] = storage[row];
      end else begin : g_empty
        assign row_data[row] = '0;
      end
    end

    assign pop_data = row_data[read_pointer];

  end else begin : g_ram

    localparam int unsigned STORED_WIDTH = $clog2(STORE_DEPTH + 1);

    // Entries in the RAM not yet read, the read in flight and the output buffer
    logic [STORED_WIDTH-1:0] stored;
    logic read_in_flight;
    logic [1:0] buffered;
    logic [1:0] kept;
    logic [1:0] room_taken;
    logic bypass;
    logic [WIDTH-1:0] store_read_data;

    assign kept = buffered - 2'(pop_accepted);
    assign room_taken = kept + 2'(read_in_flight);
    assign bypass = push_accepted && stored == '0 && room_taken < 2'd2;
    assign store_write = push_accepted && !bypass;
    assign store_read = stored != '0 && room_taken < 2'd2;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stored <= '0;
        read_in_flight <= 1'b0;
        buffered <= '0;
      end else begin
        stored <= stored + STORED_WIDTH'(store_write) - STORED_WIDTH'(store_read);
        read_in_flight <= store_read;
        buffered <= room_taken + 2'(bypass);
      end
    end

    hv_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(WIDTH)
    ) store_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (store_write),
        .write_address(write_pointer),
        .write_data   (push_data),
        .read_enable  (store_read),
        .read_address (read_pointer),
        .read_data    (store_read_data)
    );

    // Output buffer: entries kept after the pop, then the RAM word in flight, then the bypassed push
    logic [WIDTH-1:0] head_q;
    logic [WIDTH-1:0] second_q;
    logic [WIDTH-1:0] first_arrival;

    assign first_arrival = read_in_flight ? store_read_data : push_data;

    always_ff @(posedge clk) begin
      if (kept == 2'd0) begin
        head_q <= first_arrival;
      end else if (pop_accepted) begin
        head_q <= second_q;
      end

      if (kept == 2'd1) begin
        second_q <= first_arrival;
      end else if (kept == 2'd0) begin
        second_q <= push_data;
      end
    end

    assign pop_data = head_q;

  end

endmodule
