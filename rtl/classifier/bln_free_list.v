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
  reg  [        1:0] prefetch_count_reg;
  reg  [ SLOT_W-1:0] prefetch_head_reg;
  reg  [ SLOT_W-1:0] prefetch_tail_reg;
  wire [ SLOT_W-1:0] ram_rdata;

  assign init_done = !init_active_reg;
  assign avail = (prefetch_count_reg != 2'd0);
  assign slot = prefetch_head_reg;

  wire take = pop && avail;
  wire [1:0] kept = prefetch_count_reg - {1'b0, take};

  // a released slot goes straight to the prefetch queue when it has room, so a release and an
  // allocation in every cycle never starve the queue behind ram writes
  wire bypass = push && !read_pending_reg && (kept != 2'd2);
  wire push_to_ram = push && !bypass;
  wire read_issue = !init_active_reg && !push_to_ram && (ram_count_reg != 0) &&
                    ({1'b0, kept} + {2'b0, read_pending_reg} + {2'b0, bypass} < 3'd2);
  wire arrive = read_pending_reg || bypass;
  wire [SLOT_W-1:0] arrive_slot = read_pending_reg ? ram_rdata : push_slot;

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

  // two-entry prefetch queue
  always @(posedge clk) begin
    if (rst) begin
      prefetch_count_reg <= 2'd0;
    end else begin
      prefetch_count_reg <= kept + {1'b0, arrive};
    end
  end

  always @(posedge clk) begin
    if (take) prefetch_head_reg <= (kept == 2'd0) ? arrive_slot : prefetch_tail_reg;
    else if (arrive && prefetch_count_reg == 2'd0) prefetch_head_reg <= arrive_slot;
    if (arrive && kept == 2'd1) prefetch_tail_reg <= arrive_slot;
  end

endmodule
