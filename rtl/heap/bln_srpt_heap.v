`include "bln_defs.vh"

// The level and stage buses keep a slot for every index, and the root, entry and last stages
// do not use all of theirs. level_ram_write is read by the bound checker only.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

module bln_srpt_heap #(
    parameter LEVELS = 10,
    parameter SLOT_W = 10
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      s_op_valid,
    output wire                      s_op_ready,
    input  wire [               1:0] s_op_code,
    input  wire [    `BLN_KEY_W-1:0] s_op_key,
    input  wire [`BLN_ARRIVAL_W-1:0] s_op_arrival,
    input  wire [        SLOT_W-1:0] s_op_slot,
    output wire                      m_res_valid,
    output wire                      m_res_empty,
    output wire [    `BLN_KEY_W-1:0] m_res_key,
    output wire [`BLN_ARRIVAL_W-1:0] m_res_arrival,
    output wire [        SLOT_W-1:0] m_res_slot,
    output wire [          LEVELS:0] count,
    output wire                      empty,
    output wire                      full,
    output wire                      init_done,
    output wire                      busy
);

  localparam KEY_W = `BLN_KEY_W;
  localparam ARRIVAL_W = `BLN_ARRIVAL_W;
  localparam ITEM_W = 1 + KEY_W + ARRIVAL_W + SLOT_W;
  localparam OCC_W = LEVELS;
  localparam ENTRY_W = ITEM_W + OCC_W;
  localparam QUAD_W = 4 * ENTRY_W;
  localparam STATE_W = 4 + 2 * ITEM_W + LEVELS + 2 * QUAD_W + 14 * 8 + 8;
  localparam DECISION_W = 3 + LEVELS + 3 * ITEM_W;
  localparam STAGES = LEVELS + 1;

  localparam [LEVELS:0] CAPACITY = {1'b0, {LEVELS{1'b1}}};
  localparam INIT_W = LEVELS - 3;
  localparam [INIT_W-1:0] INIT_LAST = {INIT_W{1'b1}};

  localparam [1:0] OP_INSERT = `BLN_HEAP_OP_INSERT;
  localparam [1:0] OP_EXTRACT = `BLN_HEAP_OP_EXTRACT;

  // clear every row after reset
  reg              init_done_reg;
  reg [INIT_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
      init_row_reg  <= {INIT_W{1'b0}};
    end else if (!init_done_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == INIT_LAST) init_done_reg <= 1'b1;
    end
  end

  // Operations in flight together enter on alternate cycles, so every level row is read and
  // written on fixed opposite phases and the single RAM port never sees both in one cycle.
  // The phase runs only while work is in flight, and an operation into an empty pipeline
  // starts at once and sets the phase.
  reg             phase_reg;
  reg  [LEVELS:0] count_reg;
  wire            in_flight;

  wire            full_now = (count_reg == CAPACITY);
  wire            empty_now = (count_reg == {(LEVELS + 1) {1'b0}});
  wire            refuse_insert = (s_op_code == OP_INSERT) && full_now;
  wire            accept_slot = init_done_reg && (!phase_reg || !in_flight);
  wire            accept = s_op_valid && accept_slot && !refuse_insert;

  always @(posedge clk) begin
    if (rst || !init_done_reg) begin
      phase_reg <= 1'b0;
    end else if (accept) begin
      phase_reg <= 1'b1;
    end else if (in_flight) begin
      phase_reg <= !phase_reg;
    end
  end

  // count follows accepted operations
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {(LEVELS + 1) {1'b0}};
    end else if (accept) begin
      if (s_op_code == OP_INSERT) count_reg <= count_reg + 1'b1;
      else if (s_op_code == OP_EXTRACT && !empty_now) count_reg <= count_reg - 1'b1;
    end
  end

  // entry registers, the first one reads the level 1 row
  reg               op_act_reg;
  reg  [       1:0] op_kind_reg;
  reg  [ITEM_W-1:0] op_item_reg;
  reg               enter_act_reg;
  reg  [       1:0] enter_kind_reg;
  reg  [ITEM_W-1:0] enter_item_reg;
  reg               enter_fresh_hit_reg;
  wire              level_one_hit;

  always @(posedge clk) begin
    if (rst) begin
      op_act_reg    <= 1'b0;
      enter_act_reg <= 1'b0;
    end else begin
      op_act_reg    <= accept && (s_op_code != 2'd0);
      enter_act_reg <= op_act_reg;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      op_kind_reg <= s_op_code;
      op_item_reg <= {s_op_code != OP_EXTRACT, s_op_key, s_op_arrival, s_op_slot};
    end
    if (op_act_reg) begin
      enter_kind_reg      <= op_kind_reg;
      enter_item_reg      <= op_item_reg;
      enter_fresh_hit_reg <= level_one_hit;
    end
  end

  // per level buses, index by level
  wire [            LEVELS-1:0] wr_valid_next_bus;
  wire [     LEVELS*LEVELS-1:0] wr_row_next_bus;
  wire [            LEVELS-1:0] wr_valid_bus;
  wire [     LEVELS*QUAD_W-1:0] wr_quad_bus;
  wire [     LEVELS*QUAD_W-1:0] rdata_bus;
  wire [            LEVELS-1:0] level_read_en;
  wire [     LEVELS*LEVELS-1:0] level_read_row;
  wire [            LEVELS-1:0] level_write_en;
  wire [     LEVELS*LEVELS-1:0] level_write_row;
  wire [     LEVELS*QUAD_W-1:0] level_write_quad;
  wire [            LEVELS-1:0] level_ram_write;

  // per stage buses, index by stage (level + 1)
  wire [(STAGES+1)*STATE_W-1:0] state_bus;
  wire [ STAGES*DECISION_W-1:0] decision_bus;
  wire [            STAGES-1:0] stage_read_en;
  wire [     STAGES*LEVELS-1:0] stage_read_row;
  wire [            STAGES-1:0] stage_write_en;
  wire [     STAGES*LEVELS-1:0] stage_write_row;
  wire [     STAGES*QUAD_W-1:0] stage_write_quad;
  wire [            STAGES-1:0] stage_res_valid;
  wire [            STAGES-1:0] stage_res_empty;
  wire [     STAGES*ITEM_W-1:0] stage_res_item;

  reg  [           ENTRY_W-1:0] root_reg;

  assign level_one_hit = wr_valid_next_bus[1] && (wr_row_next_bus[LEVELS+:LEVELS] == {LEVELS{1'b0}});
  assign state_bus[STATE_W-1:0] = {
    enter_fresh_hit_reg,
    2'b00,
    {(STATE_W - 7 - ITEM_W) {1'b0}},
    enter_item_reg,
    1'b0,
    enter_kind_reg,
    enter_act_reg
  };

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam LEVEL = stage - 1;
      wire [    QUAD_W-1:0] own_wr_quad;
      wire [    QUAD_W-1:0] child_wr_quad;
      wire [    QUAD_W-1:0] fresh_wr_quad;
      wire [    QUAD_W-1:0] fresh_rdata;
      wire                  own_wr_valid_next;
      wire [    LEVELS-1:0] own_wr_row_next;
      wire                  child_wr_valid_next;
      wire [    LEVELS-1:0] child_wr_row_next;
      wire                  fresh_wr_valid_next;
      wire [    LEVELS-1:0] fresh_wr_row_next;
      wire [DECISION_W-1:0] pending;

      if (LEVEL >= 1) begin : g_own
        assign own_wr_quad = wr_quad_bus[LEVEL*QUAD_W+:QUAD_W];
      end else begin : g_own_none
        assign own_wr_quad = {QUAD_W{1'b0}};
      end

      if (LEVEL + 1 >= 1 && LEVEL + 1 < LEVELS) begin : g_child
        assign child_wr_quad     = wr_quad_bus[(LEVEL+1)*QUAD_W+:QUAD_W];
        assign own_wr_valid_next = wr_valid_next_bus[LEVEL+1];
        assign own_wr_row_next   = wr_row_next_bus[(LEVEL+1)*LEVELS+:LEVELS];
      end else begin : g_child_none
        assign child_wr_quad     = {QUAD_W{1'b0}};
        assign own_wr_valid_next = 1'b0;
        assign own_wr_row_next   = {LEVELS{1'b0}};
      end

      if (LEVEL + 2 < LEVELS) begin : g_fresh
        assign fresh_wr_quad       = wr_quad_bus[(LEVEL+2)*QUAD_W+:QUAD_W];
        assign fresh_rdata         = rdata_bus[(LEVEL+2)*QUAD_W+:QUAD_W];
        assign child_wr_valid_next = wr_valid_next_bus[LEVEL+2];
        assign child_wr_row_next   = wr_row_next_bus[(LEVEL+2)*LEVELS+:LEVELS];
      end else begin : g_fresh_none
        assign fresh_wr_quad       = {QUAD_W{1'b0}};
        assign fresh_rdata         = {QUAD_W{1'b0}};
        assign child_wr_valid_next = 1'b0;
        assign child_wr_row_next   = {LEVELS{1'b0}};
      end

      if (LEVEL + 3 < LEVELS) begin : g_ahead
        assign fresh_wr_valid_next = wr_valid_next_bus[LEVEL+3];
        assign fresh_wr_row_next   = wr_row_next_bus[(LEVEL+3)*LEVELS+:LEVELS];
      end else begin : g_ahead_none
        assign fresh_wr_valid_next = 1'b0;
        assign fresh_wr_row_next   = {LEVELS{1'b0}};
      end

      if (stage + 2 < STAGES) begin : g_pending
        assign pending = decision_bus[(stage+2)*DECISION_W+:DECISION_W];
      end else begin : g_pending_none
        assign pending = {DECISION_W{1'b0}};
      end

      bln_srpt_heap_level #(
          .LEVELS(LEVELS),
          .SLOT_W(SLOT_W),
          .LEVEL (LEVEL)
      ) u_level (
          .clk                (clk),
          .rst                (rst),
          .in_state           (state_bus[stage*STATE_W+:STATE_W]),
          .root_entry         (root_reg),
          .own_wr_quad        (own_wr_quad),
          .child_wr_quad      (child_wr_quad),
          .fresh_wr_quad      (fresh_wr_quad),
          .own_wr_valid_next  (own_wr_valid_next),
          .own_wr_row_next    (own_wr_row_next),
          .child_wr_valid_next(child_wr_valid_next),
          .child_wr_row_next  (child_wr_row_next),
          .fresh_wr_valid_next(fresh_wr_valid_next),
          .fresh_wr_row_next  (fresh_wr_row_next),
          .fresh_rdata        (fresh_rdata),
          .pending            (pending),
          .out_state          (state_bus[(stage+1)*STATE_W+:STATE_W]),
          .read_en            (stage_read_en[stage]),
          .read_row           (stage_read_row[stage*LEVELS+:LEVELS]),
          .write_en           (stage_write_en[stage]),
          .write_row          (stage_write_row[stage*LEVELS+:LEVELS]),
          .write_quad         (stage_write_quad[stage*QUAD_W+:QUAD_W]),
          .decision           (decision_bus[stage*DECISION_W+:DECISION_W]),
          .res_valid          (stage_res_valid[stage]),
          .res_empty          (stage_res_empty[stage]),
          .res_item           (stage_res_item[stage*ITEM_W+:ITEM_W])
      );
    end
  endgenerate

  // root in flops, written in the cycle it is decided
  always @(posedge clk) begin
    if (rst) begin
      root_reg <= {ENTRY_W{1'b0}};
    end else if (stage_write_en[1]) begin
      root_reg <= stage_write_quad[QUAD_W+:ENTRY_W];
    end
  end

  // level rows below the root
  genvar level;
  generate
    assign wr_valid_bus[0] = 1'b0;
    assign wr_valid_next_bus[0] = 1'b0;
    assign wr_row_next_bus[0+:LEVELS] = {LEVELS{1'b0}};
    assign wr_quad_bus[0+:QUAD_W] = {QUAD_W{1'b0}};
    assign rdata_bus[0+:QUAD_W] = {QUAD_W{1'b0}};
    assign level_read_en[0] = 1'b0;
    assign level_read_row[0+:LEVELS] = {LEVELS{1'b0}};
    assign level_write_en[0] = 1'b0;
    assign level_write_row[0+:LEVELS] = {LEVELS{1'b0}};
    assign level_write_quad[0+:QUAD_W] = {QUAD_W{1'b0}};
    assign level_ram_write[0] = 1'b0;

    for (level = 1; level < LEVELS; level = level + 1) begin : g_row
      localparam ENTRIES = (level == 1) ? 2 : 4;
      localparam OCC_BITS = (level < LEVELS - 1) ? (LEVELS - level) : 0;
      localparam STORED_W = ITEM_W + OCC_BITS;
      localparam DEPTH = (level <= 2) ? 1 : (1 << (level - 2));
      localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

      if (level == 1) begin : g_read_entry
        assign level_read_en[level] = op_act_reg;
        assign level_read_row[level*LEVELS+:LEVELS] = {LEVELS{1'b0}};
      end else begin : g_read_stage
        assign level_read_en[level] = stage_read_en[level-2];
        assign level_read_row[level*LEVELS+:LEVELS] = stage_read_row[(level-2)*LEVELS+:LEVELS];
      end
      assign level_write_en[level] = stage_write_en[level+1];
      assign level_write_row[level*LEVELS+:LEVELS] = stage_write_row[(level+1)*LEVELS+:LEVELS];
      assign level_write_quad[level*QUAD_W+:QUAD_W] = stage_write_quad[(level+1)*QUAD_W+:QUAD_W];

      // pending write, kept two cycles so that it lands on the write phase
      reg              wr_valid_reg;
      reg              wr_age_reg;
      reg [LEVELS-1:0] wr_row_reg;
      reg [QUAD_W-1:0] wr_quad_reg;

      always @(posedge clk) begin
        if (rst) begin
          wr_valid_reg <= 1'b0;
          wr_age_reg   <= 1'b0;
        end else if (level_write_en[level]) begin
          wr_valid_reg <= 1'b1;
          wr_age_reg   <= 1'b0;
        end else if (wr_valid_reg) begin
          wr_valid_reg <= !wr_age_reg;
          wr_age_reg   <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (level_write_en[level]) begin
          wr_row_reg  <= level_write_row[level*LEVELS+:LEVELS];
          wr_quad_reg <= level_write_quad[level*QUAD_W+:QUAD_W];
        end
      end

      assign wr_valid_bus[level] = wr_valid_reg;
      assign wr_quad_bus[level*QUAD_W+:QUAD_W] = wr_quad_reg;

      // the stage above compares its next rows with these
      assign wr_valid_next_bus[level] = level_write_en[level] || (wr_valid_reg && !wr_age_reg);
      assign wr_row_next_bus[level*LEVELS+:LEVELS] = level_write_en[level] ?
          level_write_row[level*LEVELS+:LEVELS] : wr_row_reg;

      // port
      wire ram_write = !init_done_reg || (wr_valid_reg && wr_age_reg);
      assign level_ram_write[level] = ram_write;
      wire                        ram_read = level_read_en[level];
      wire [          LEVELS-1:0] read_row = level_read_row[level*LEVELS+:LEVELS];
      wire [          ADDR_W-1:0] ram_addr;
      wire [ENTRIES*STORED_W-1:0] ram_wdata;
      wire [ENTRIES*STORED_W-1:0] ram_rdata;

      if (DEPTH > 1) begin : g_addr
        assign ram_addr = !init_done_reg ? init_row_reg[ADDR_W-1:0] :
            ram_write ? wr_row_reg[ADDR_W-1:0] : read_row[ADDR_W-1:0];
      end else begin : g_addr_one
        assign ram_addr = 1'b0;
      end

      genvar entry;
      for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
        if (entry < ENTRIES) begin : g_stored
          wire [ ENTRY_W-1:0] quad_entry = wr_quad_reg[entry*ENTRY_W+:ENTRY_W];
          wire [STORED_W-1:0] stored = ram_rdata[entry*STORED_W+:STORED_W];
          if (OCC_BITS > 0) begin : g_occ
            assign ram_wdata[entry*STORED_W+:STORED_W] = init_done_reg ?
                {quad_entry[OCC_W+:ITEM_W], quad_entry[OCC_BITS-1:0]} : {STORED_W{1'b0}};
            assign rdata_bus[level*QUAD_W+entry*ENTRY_W+:ENTRY_W] = {
              stored[OCC_BITS+:ITEM_W], {(OCC_W - OCC_BITS) {1'b0}}, stored[OCC_BITS-1:0]
            };
          end else begin : g_leaf
            assign ram_wdata[entry*STORED_W+:STORED_W] = init_done_reg ?
                quad_entry[OCC_W+:ITEM_W] : {STORED_W{1'b0}};
            assign rdata_bus[level*QUAD_W+entry*ENTRY_W+:ENTRY_W] = {stored, {OCC_W{1'b0}}};
          end
        end else begin : g_absent
          assign rdata_bus[level*QUAD_W+entry*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        end
      end

      bln_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(ENTRIES * STORED_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );
    end
  endgenerate

  // result
  reg              res_valid_reg;
  reg              res_empty_reg;
  reg [ITEM_W-1:0] res_item_reg;

  always @(posedge clk) begin
    if (rst) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= stage_res_valid[1];
    end
  end

  always @(posedge clk) begin
    if (stage_res_valid[1]) begin
      res_empty_reg <= stage_res_empty[1];
      res_item_reg  <= stage_res_item[ITEM_W+:ITEM_W];
    end
  end

  reg     stages_busy;
  integer scan;
  always @(*) begin
    stages_busy = 1'b0;
    for (scan = 1; scan <= STAGES; scan = scan + 1) begin
      stages_busy = stages_busy | state_bus[scan*STATE_W];
    end
  end

  assign s_op_ready = accept_slot && !refuse_insert;
  assign m_res_valid = res_valid_reg;
  assign m_res_empty = res_empty_reg;
  assign m_res_key = res_item_reg[ARRIVAL_W+SLOT_W+:KEY_W];
  assign m_res_arrival = res_item_reg[SLOT_W+:ARRIVAL_W];
  assign m_res_slot = res_item_reg[SLOT_W-1:0];
  assign count = count_reg;
  assign empty = empty_now;
  assign full = full_now;
  assign init_done = init_done_reg;
  assign in_flight = op_act_reg || enter_act_reg || stages_busy || (|wr_valid_bus) || res_valid_reg;
  assign busy = in_flight;

endmodule
