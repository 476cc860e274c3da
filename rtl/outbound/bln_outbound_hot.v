module bln_outbound_hot #(
    parameter SLOT_W  = 10,
    parameter STATE_W = 2,
    parameter GEN_W   = 6,
    parameter LOW_W   = 8,
    parameter BANK_W  = 6,
    parameter GROUP_W = 2,
    parameter SOURCES = 4
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [       SOURCES-1:0] candidate_valid,
    input  wire [SOURCES*SLOT_W-1:0] candidate_slot,
    input  wire [       SOURCES-1:0] request,
    output wire [       STATE_W-1:0] read_state,
    output wire [         GEN_W-1:0] read_gen,
    output wire [         LOW_W-1:0] read_msn_low,
    input  wire                      live_valid,
    input  wire                      live_we,
    input  wire [        SLOT_W-1:0] live_slot,
    input  wire [       STATE_W-1:0] live_state,
    input  wire [         GEN_W-1:0] live_gen,
    input  wire [         LOW_W-1:0] live_msn_low,
    input  wire                      intake_valid,
    input  wire                      intake_we,
    input  wire [        SLOT_W-1:0] intake_slot,
    input  wire [       STATE_W-1:0] intake_state
);

  localparam BANK_SEL_W = SLOT_W - BANK_W;
  localparam BANKS = 1 << BANK_SEL_W;
  localparam BANK_SIZE = 1 << BANK_W;
  localparam GROUPS = 1 << GROUP_W;
  localparam WORD_W = STATE_W + GEN_W + LOW_W;
  localparam [STATE_W-1:0] STATE_FREE = {STATE_W{1'b0}};
  localparam [BANKS-1:0] BANK_ONE = 1;

  // Every source that may be admitted keeps its slot decoded in registers: the bank as one-hot
  // and the entry index once for each group of banks. The read a cycle after admission only picks
  // the admitted source's copy, so the admission decision drives no decode, and each copy drives
  // the selects of its own group only.
  reg [BANKS-1:0] source_bank_hot_reg[0:SOURCES-1];
  reg [BANK_SEL_W-1:0] source_bank_reg[0:SOURCES-1];
  reg [BANK_W-1:0] source_index_reg[0:SOURCES*GROUPS-1];
  reg [SOURCES-1:0] request_reg;

  genvar source;
  genvar group;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      wire [SLOT_W-1:0] slot = candidate_slot[source*SLOT_W+:SLOT_W];

      always @(posedge clk) begin
        if (candidate_valid[source]) begin
          source_bank_hot_reg[source] <= {{(BANKS - 1) {1'b0}}, 1'b1} << slot[SLOT_W-1:BANK_W];
          source_bank_reg[source] <= slot[SLOT_W-1:BANK_W];
        end
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        always @(posedge clk) begin
          if (candidate_valid[source] && (slot[SLOT_W-1-:GROUP_W] == group)) begin
            source_index_reg[source*GROUPS+group] <= slot[BANK_W-1:0];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) request_reg <= {SOURCES{1'b0}};
    else request_reg <= request;
  end

  reg [BANKS-1:0] read_bank_hot;
  reg [BANK_SEL_W-1:0] read_bank;
  reg [GROUPS*BANK_W-1:0] group_index;
  reg [BANK_SEL_W-1:0] read_bank_reg;
  integer pick;
  integer pick_group;

  always @(*) begin
    read_bank_hot = {BANKS{1'b0}};
    read_bank = {BANK_SEL_W{1'b0}};
    group_index = {(GROUPS * BANK_W) {1'b0}};
    for (pick = 0; pick < SOURCES; pick = pick + 1) begin
      read_bank_hot = read_bank_hot | (source_bank_hot_reg[pick] & {BANKS{request_reg[pick]}});
      read_bank = read_bank | (source_bank_reg[pick] & {BANK_SEL_W{request_reg[pick]}});
      for (pick_group = 0; pick_group < GROUPS; pick_group = pick_group + 1) begin
        group_index[pick_group*BANK_W+:BANK_W] = group_index[pick_group*BANK_W+:BANK_W] |
            (source_index_reg[pick*GROUPS+pick_group] & {BANK_W{request_reg[pick]}});
      end
    end
  end

  always @(posedge clk) begin
    if (|request_reg) read_bank_reg <= read_bank;
  end

  reg [BANKS-1:0] live_bank_hot_reg;
  reg [BANK_SIZE-1:0] live_entry_hot_reg;
  reg [STATE_W-1:0] live_state_reg;
  reg [GEN_W-1:0] live_gen_reg;
  reg [LOW_W-1:0] live_msn_low_reg;
  reg [BANKS-1:0] intake_bank_hot_reg;
  reg [BANK_SIZE-1:0] intake_entry_hot_reg;
  reg [STATE_W-1:0] intake_state_reg;

  always @(posedge clk) begin
    if (rst) begin
      live_bank_hot_reg   <= {BANKS{1'b0}};
      intake_bank_hot_reg <= {BANKS{1'b0}};
    end else begin
      live_bank_hot_reg   <= live_we ? BANK_ONE << live_slot[SLOT_W-1:BANK_W] : {BANKS{1'b0}};
      intake_bank_hot_reg <= intake_we ? BANK_ONE << intake_slot[SLOT_W-1:BANK_W] : {BANKS{1'b0}};
    end
  end

  // the entry and data of a write are taken with every candidate, and only the bank needs the
  // decision
  always @(posedge clk) begin
    if (live_valid) begin
      live_entry_hot_reg <= {{(BANK_SIZE - 1) {1'b0}}, 1'b1} << live_slot[BANK_W-1:0];
      live_state_reg     <= live_state;
      live_gen_reg       <= live_gen;
      live_msn_low_reg   <= live_msn_low;
    end
    if (intake_valid) begin
      intake_entry_hot_reg <= {{(BANK_SIZE - 1) {1'b0}}, 1'b1} << intake_slot[BANK_W-1:0];
      intake_state_reg     <= intake_state;
    end
  end

  wire [BANKS*WORD_W-1:0] bank_word;
  reg  [BANKS*WORD_W-1:0] bank_word_reg;

  // banks of per-slot flops, each behind its own clock gate
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_live = live_bank_hot_reg[bank];
      wire bank_intake = intake_bank_hot_reg[bank];
      wire [BANK_W-1:0] index = group_index[(bank>>(BANK_SEL_W-GROUP_W))*BANK_W+:BANK_W];
      wire bank_clk;
      reg [STATE_W-1:0] state_reg[0:BANK_SIZE-1];
      reg [GEN_W-1:0] gen_reg[0:BANK_SIZE-1];
      reg [LOW_W-1:0] msn_low_reg[0:BANK_SIZE-1];
      integer entry;

      bln_clock_gate u_gate (
          .clk    (clk),
          .en     (rst || bank_live || bank_intake),
          .test_en(1'b0),
          .gclk   (bank_clk)
      );

      always @(posedge bank_clk) begin
        for (entry = 0; entry < BANK_SIZE; entry = entry + 1) begin
          if (rst) begin
            state_reg[entry]   <= STATE_FREE;
            gen_reg[entry]     <= {GEN_W{1'b0}};
            msn_low_reg[entry] <= {LOW_W{1'b0}};
          end else if (bank_live && live_entry_hot_reg[entry]) begin
            state_reg[entry]   <= live_state_reg;
            gen_reg[entry]     <= live_gen_reg;
            msn_low_reg[entry] <= live_msn_low_reg;
          end else if (bank_intake && intake_entry_hot_reg[entry]) begin
            state_reg[entry] <= intake_state_reg;
          end
        end
      end

      assign bank_word[bank*WORD_W+:WORD_W] = {
        state_reg[index], gen_reg[index], msn_low_reg[index]
      };

      // read port: only the word of the bank being read is registered
      always @(posedge clk) begin
        if (read_bank_hot[bank]) begin
          bank_word_reg[bank*WORD_W+:WORD_W] <= bank_word[bank*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  wire [WORD_W-1:0] read_word = bank_word_reg[read_bank_reg*WORD_W+:WORD_W];

  assign read_state   = read_word[WORD_W-1-:STATE_W];
  assign read_gen     = read_word[LOW_W+:GEN_W];
  assign read_msn_low = read_word[LOW_W-1:0];

endmodule
