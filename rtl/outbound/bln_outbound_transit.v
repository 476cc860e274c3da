`include "bln_defs.vh"

module bln_outbound_transit #(
    parameter DEPTH     = 16,
    parameter WITH_DESC = 1,
    parameter COUNT_W   = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   push,
    input  wire [`BLN_SLOT_W-1:0] push_slot,
    input  wire [ `BLN_GEN_W-1:0] push_gen,
    input  wire                   header_left,
    input  wire                   desc_left,
    input  wire [`BLN_SLOT_W-1:0] slot_lookup,
    output wire                   slot_hit,
    input  wire                   mark,
    input  wire [`BLN_SLOT_W-1:0] mark_slot,
    input  wire [`BLN_SLOT_W-1:0] head_lookup_slot,
    input  wire [ `BLN_GEN_W-1:0] head_lookup_gen,
    output wire                   head_hit,
    input  wire [`BLN_SLOT_W-1:0] hold_lookup_slot,
    input  wire [ `BLN_GEN_W-1:0] hold_lookup_gen,
    output wire                   hold_hit,
    input  wire [`BLN_SLOT_W-1:0] park_lookup_slot,
    input  wire [ `BLN_GEN_W-1:0] park_lookup_gen,
    output wire                   park_hit,
    output wire [    COUNT_W-1:0] count,
    output wire [    COUNT_W-1:0] count_next
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam GEN_W = `BLN_GEN_W;
  localparam PTR_W = $clog2(DEPTH);

  // Packets of one kind leave both ports in the order they were pushed, so each port keeps its
  // own read pointer, and an entry is free once both have passed it.
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] header_ptr_reg;
  reg [PTR_W-1:0] desc_ptr_reg;
  reg [DEPTH-1:0] header_wait_reg;
  reg [DEPTH-1:0] desc_wait_reg;
  reg [DEPTH-1:0] seen_reg;
  reg [DEPTH-1:0] mark_match;
  reg [COUNT_W-1:0] count_reg;
  reg [SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [GEN_W-1:0] gen_reg[0:DEPTH-1];

  wire [DEPTH-1:0] held = header_wait_reg | desc_wait_reg;
  wire desc_leaves_here = desc_left && (desc_ptr_reg == header_ptr_reg);
  wire freed_by_header = header_left && (!desc_wait_reg[header_ptr_reg] || desc_leaves_here);
  wire freed_by_desc = desc_left && !header_wait_reg[desc_ptr_reg];
  assign count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
      {{(COUNT_W - 1) {1'b0}}, freed_by_header} - {{(COUNT_W - 1) {1'b0}}, freed_by_desc};

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg   <= {PTR_W{1'b0}};
      header_ptr_reg  <= {PTR_W{1'b0}};
      desc_ptr_reg    <= {PTR_W{1'b0}};
      header_wait_reg <= {DEPTH{1'b0}};
      desc_wait_reg   <= {DEPTH{1'b0}};
      seen_reg        <= {DEPTH{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
    end else begin
      if (mark) seen_reg <= seen_reg | mark_match;

      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
        header_wait_reg[write_ptr_reg] <= 1'b1;
        desc_wait_reg[write_ptr_reg] <= (WITH_DESC != 0);
        seen_reg[write_ptr_reg] <= 1'b0;
      end

      if (header_left) begin
        header_ptr_reg <= header_ptr_reg + 1'b1;
        header_wait_reg[header_ptr_reg] <= 1'b0;
      end

      if (desc_left) begin
        desc_ptr_reg <= desc_ptr_reg + 1'b1;
        desc_wait_reg[desc_ptr_reg] <= 1'b0;
      end

      if (push || freed_by_header || freed_by_desc) count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      slot_reg[write_ptr_reg] <= push_slot;
      gen_reg[write_ptr_reg]  <= push_gen;
    end
  end

  // Lookups. The slot lookup counts only packets that an earlier mark of their slot already
  // found, that is packets that have waited since then.
  reg slot_hit_comb;
  reg head_hit_comb;
  reg hold_hit_comb;
  reg park_hit_comb;
  integer entry;

  always @(*) begin
    slot_hit_comb = 1'b0;
    head_hit_comb = 1'b0;
    hold_hit_comb = 1'b0;
    park_hit_comb = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      mark_match[entry] = held[entry] && (slot_reg[entry] == mark_slot);
      if (held[entry] && seen_reg[entry] && (slot_reg[entry] == slot_lookup)) slot_hit_comb = 1'b1;
      if (held[entry] && (slot_reg[entry] == head_lookup_slot) &&
          (gen_reg[entry] == head_lookup_gen))
        head_hit_comb = 1'b1;
      if (held[entry] && (slot_reg[entry] == hold_lookup_slot) &&
          (gen_reg[entry] == hold_lookup_gen))
        hold_hit_comb = 1'b1;
      if (held[entry] && (slot_reg[entry] == park_lookup_slot) &&
          (gen_reg[entry] == park_lookup_gen))
        park_hit_comb = 1'b1;
    end
  end

  assign slot_hit = slot_hit_comb;
  assign head_hit = head_hit_comb;
  assign hold_hit = hold_hit_comb;
  assign park_hit = park_hit_comb;
  assign count    = count_reg;

endmodule
