`include "bln_defs.vh"

module bln_free_list (
    input  wire                   clk,
    input  wire                   rst,
    output wire                   init_done,
    input  wire                   pop,
    output wire                   avail,
    output wire [`BLN_SLOT_W-1:0] slot,
    input  wire                   push,
    input  wire [`BLN_SLOT_W-1:0] push_slot
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam COUNT_W = SLOT_W + 1;
  localparam [COUNT_W-1:0] SLOTS = `BLN_N_SLOTS;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};

  reg                init_active_reg;
  reg  [ SLOT_W-1:0] init_addr_reg;
  reg  [ SLOT_W-1:0] read_ptr_reg;
  reg  [ SLOT_W-1:0] write_ptr_reg;
  reg  [COUNT_W-1:0] ram_count_reg;
  reg                read_pending_reg;
  reg  [        1:0] queue_count_reg;
  reg  [ SLOT_W-1:0] queue_reg        [0:2];
  wire [ SLOT_W-1:0] ram_rdata;

  assign init_done = !init_active_reg;
  wire queued = (queue_count_reg != 2'd0);

  // a slot released in the cycle of an allocation is handed out at once when nothing is queued
  assign avail = queued || push;
  assign slot  = queued ? queue_reg[0] : push_slot;

  wire take = pop && queued;
  wire direct = pop && !queued && push;

  // the ram side is steered by registered state alone, which the three-entry queue allows, so an
  // allocation decided late in the cycle reaches only the queue. A released slot goes straight
  // to the queue when it has room, so a release and an allocation in every cycle never starve it.
  wire [2:0] promised = {1'b0, queue_count_reg} + {2'b0, read_pending_reg};
  wire bypass = push && (promised <= 3'd2);
  wire push_to_ram = push && !bypass;
  wire read_issue = !init_active_reg && !push_to_ram && (ram_count_reg != 0) && (promised + {2'b0, bypass} <= 3'd2);

  // slot ram
  wire ram_write = init_active_reg || push_to_ram;
  wire [SLOT_W-1:0] ram_addr = init_active_reg ? init_addr_reg : push_to_ram ? write_ptr_reg : read_ptr_reg;
  wire [SLOT_W-1:0] ram_wdata = init_active_reg ? init_addr_reg : push_slot;

  bln_ram_sp #(
      .DEPTH(`BLN_N_SLOTS),
      .WIDTH(SLOT_W)
  ) u_slots (
      .clk  (clk),
      .en   (ram_write || read_issue),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // init fill and pointers
  always @(posedge clk) begin
    if (rst) begin
      init_active_reg  <= 1'b1;
      init_addr_reg    <= {SLOT_W{1'b0}};
      read_ptr_reg     <= {SLOT_W{1'b0}};
      write_ptr_reg    <= {SLOT_W{1'b0}};
      ram_count_reg    <= {COUNT_W{1'b0}};
      read_pending_reg <= 1'b0;
    end else if (init_active_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_SLOT) begin
        init_active_reg <= 1'b0;
        ram_count_reg   <= SLOTS;
      end
    end else begin
      read_pending_reg <= read_issue;
      if (read_issue) read_ptr_reg <= read_ptr_reg + 1'b1;
      if (push_to_ram) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (push_to_ram && !read_issue) ram_count_reg <= ram_count_reg + 1'b1;
      else if (read_issue && !push_to_ram) ram_count_reg <= ram_count_reg - 1'b1;
    end
  end

  // queue: the ram word first, then the released slot
  wire stored = bypass && !direct;
  wire [1:0] kept = queue_count_reg - {1'b0, take};
  wire [1:0] arrivals = {1'b0, read_pending_reg} + {1'b0, stored};
  wire [SLOT_W-1:0] first_arrival = read_pending_reg ? ram_rdata : push_slot;

  reg [SLOT_W-1:0] queue_next[0:2];
  integer entry;
  always @(*) begin
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (take) queue_next[entry] = (entry < 2) ? queue_reg[entry+1] : queue_reg[entry];
      else queue_next[entry] = queue_reg[entry];
      if (arrivals != 2'd0 && kept == entry[1:0]) queue_next[entry] = first_arrival;
      if (arrivals == 2'd2 && kept + 2'd1 == entry[1:0]) queue_next[entry] = push_slot;
    end
  end

  always @(posedge clk) begin
    if (rst) queue_count_reg <= 2'd0;
    else queue_count_reg <= kept + arrivals;
  end

  always @(posedge clk) begin
    if (take || arrivals != 2'd0) begin
      for (entry = 0; entry < 3; entry = entry + 1) queue_reg[entry] <= queue_next[entry];
    end
  end

endmodule
