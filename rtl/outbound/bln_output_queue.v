module bln_output_queue #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count,
    output wire [COUNT_W-1:0] count_next
);

  // The head sits in an output register and the rest in a ring, so the outputs come straight
  // from flops. An entry pushed into an empty queue goes to the head at once, and the latency is
  // that of a plain FIFO.
  localparam RING = DEPTH - 1;
  localparam PTR_W = (RING > 1) ? $clog2(RING) : 1;
  localparam integer LAST_INDEX = RING - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer FULL_COUNT = DEPTH;
  localparam [COUNT_W-1:0] FULL = FULL_COUNT[COUNT_W-1:0];

  reg                head_valid_reg;
  reg  [  WIDTH-1:0] head_data_reg;
  reg  [  PTR_W-1:0] write_ptr_reg;
  reg  [  PTR_W-1:0] read_ptr_reg;
  reg  [COUNT_W-1:0] ring_count_reg;
  reg  [COUNT_W-1:0] count_reg;

  reg  [  WIDTH-1:0] ring_reg                                                     [0:RING-1];

  wire               push = s_valid && s_ready;
  wire               pop = head_valid_reg && m_ready;
  wire               ring_empty = (ring_count_reg == {COUNT_W{1'b0}});
  wire               push_head = push && (!head_valid_reg || (pop && ring_empty));
  wire               push_ring = push && !push_head;
  wire               pop_ring = pop && !ring_empty;

  assign s_ready = (count != FULL);
  assign m_valid = head_valid_reg;
  assign m_data = head_data_reg;
  assign count = count_reg;
  assign count_next = (push == pop) ? count_reg : push ? count_reg + 1'b1 : count_reg - 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
      write_ptr_reg  <= {PTR_W{1'b0}};
      read_ptr_reg   <= {PTR_W{1'b0}};
      ring_count_reg <= {COUNT_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
      if (push_head || pop) head_valid_reg <= push_head || pop_ring;
      if (push_ring)
        write_ptr_reg <= (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      if (pop_ring) read_ptr_reg <= (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      if (push_ring != pop_ring) begin
        ring_count_reg <= push_ring ? ring_count_reg + 1'b1 : ring_count_reg - 1'b1;
      end
    end
  end

  // the ring holds no power of two entries, so its head is picked without an index past its end
  reg [WIDTH-1:0] ring_head;
  integer place;

  always @(*) begin
    ring_head = {WIDTH{1'b0}};
    for (place = 0; place < RING; place = place + 1) begin
      if (read_ptr_reg == place[PTR_W-1:0]) ring_head = ring_reg[place];
    end
  end

  always @(posedge clk) begin
    if (push_head) head_data_reg <= s_data;
    else if (pop_ring) head_data_reg <= ring_head;
  end

  always @(posedge clk) begin
    if (push_ring) ring_reg[write_ptr_reg] <= s_data;
  end

endmodule
