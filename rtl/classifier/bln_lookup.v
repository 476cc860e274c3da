`include "bln_defs.vh"

module bln_lookup #(
    parameter INDEX_W     = 9,
    parameter CAM_ENTRIES = 16,
    parameter ENTRY_W     = 1 + `BLN_KEY_W + `BLN_MSN_W + `BLN_INC_W + `BLN_SLOT_W
) (
    input  wire                               clk,
    input  wire                               rst,
    output wire                               init_done,
    input  wire                               read_lookup,
    input  wire                               read_release,
    input  wire [                INDEX_W-1:0] read_index0,
    input  wire [                INDEX_W-1:0] read_index1,
    input  wire [             `BLN_LOC_W-1:0] read_loc,
    input  wire [             `BLN_KEY_W-1:0] compare_key,
    input  wire [             `BLN_MSN_W-1:0] compare_msn,
    input  wire [             `BLN_INC_W-1:0] compare_inc,
    output wire [                        3:0] way_valid,
    output wire [                        3:0] way_match,
    output wire [          4*`BLN_SLOT_W-1:0] way_slot,
    output wire [            CAM_ENTRIES-1:0] cam_valid,
    output wire [            CAM_ENTRIES-1:0] cam_match,
    output wire [CAM_ENTRIES*`BLN_SLOT_W-1:0] cam_slot,
    input  wire                               write_valid,
    input  wire [             `BLN_LOC_W-1:0] write_loc,
    input  wire [                ENTRY_W-1:0] write_entry,
    output wire [  4*`BLN_POSTED_COUNT_W-1:0] way_held_next
);

  localparam KEY_LO = 1;
  localparam MSN_LO = KEY_LO + `BLN_KEY_W;
  localparam INC_LO = MSN_LO + `BLN_MSN_W;
  localparam SLOT_LO = INC_LO + `BLN_INC_W;
  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};
  localparam CAM_INDEX_W = $clog2(CAM_ENTRIES);

  reg init_active_reg;
  reg [INDEX_W-1:0] init_index_reg;

  assign init_done = !init_active_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_index_reg  <= {INDEX_W{1'b0}};
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_INDEX) init_active_reg <= 1'b0;
    end
  end

  wire write_ram = write_valid && !write_loc[`BLN_LOC_CAM];
  wire write_cam = write_valid && write_loc[`BLN_LOC_CAM];
  wire [1:0] write_way = {write_loc[`BLN_LOC_BANK], write_loc[`BLN_LOC_WAY]};
  wire [1:0] release_way = {read_loc[`BLN_LOC_BANK], read_loc[`BLN_LOC_WAY]};

  // bucket rams, one per bank and way, with posted writes. Each ram is split on the index bit that
  // src id bit 0 enters, so that consecutive peers go to different halves.
  localparam BANK0_SPLIT = 0;
  localparam BANK1_SPLIT = 2;
  genvar way;
  generate
    for (way = 0; way < 4; way = way + 1) begin : g_way
      wire [ENTRY_W-1:0] rdata;
      wire this_write = write_ram && (write_way == way);
      wire this_read = read_lookup || (read_release && !read_loc[`BLN_LOC_CAM] && release_way == way);
      wire [INDEX_W-1:0] lookup_index = (way < 2) ? read_index0 : read_index1;

      bln_ram_posted #(
          .DEPTH  (1 << INDEX_W),
          .WIDTH   (ENTRY_W),
          .ENTRIES (`BLN_POSTED_ENTRIES),
          .BANK_BIT((way < 2) ? BANK0_SPLIT : BANK1_SPLIT)
      ) u_ram (
          .clk       (clk),
          .rst       (rst),
          .clear     (init_active_reg),
          .clear_addr(init_index_reg),
          .read      (this_read),
          .read_addr (read_release ? read_loc[`BLN_LOC_INDEX] : lookup_index),
          .rdata     (rdata),
          .write     (this_write),
          .write_addr(write_loc[`BLN_LOC_INDEX]),
          .write_data(write_entry),
          .held_next (way_held_next[way*`BLN_POSTED_COUNT_W+:`BLN_POSTED_COUNT_W])
      );

      assign way_valid[way] = rdata[0];
      assign way_match[way] = rdata[0] && (rdata[KEY_LO+:`BLN_KEY_W] == compare_key) &&
                              (rdata[MSN_LO+:`BLN_MSN_W] == compare_msn) &&
                              (rdata[INC_LO+:`BLN_INC_W] == compare_inc);
      assign way_slot[way*`BLN_SLOT_W+:`BLN_SLOT_W] = rdata[SLOT_LO+:`BLN_SLOT_W];
    end
  endgenerate

  // overflow cam
  reg [CAM_ENTRIES-1:0] cam_valid_reg;
  reg [`BLN_KEY_W-1:0] cam_key_reg[0:CAM_ENTRIES-1];
  reg [`BLN_MSN_W-1:0] cam_msn_reg[0:CAM_ENTRIES-1];
  reg [`BLN_INC_W-1:0] cam_inc_reg[0:CAM_ENTRIES-1];
  reg [`BLN_SLOT_W-1:0] cam_slot_reg[0:CAM_ENTRIES-1];
  wire [CAM_INDEX_W-1:0] cam_write_index = write_loc[CAM_INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) cam_valid_reg <= {CAM_ENTRIES{1'b0}};
    else if (write_cam) cam_valid_reg[cam_write_index] <= write_entry[0];
  end

  always @(posedge clk) begin
    if (write_cam && write_entry[0]) begin
      cam_key_reg[cam_write_index]  <= write_entry[KEY_LO+:`BLN_KEY_W];
      cam_msn_reg[cam_write_index]  <= write_entry[MSN_LO+:`BLN_MSN_W];
      cam_inc_reg[cam_write_index]  <= write_entry[INC_LO+:`BLN_INC_W];
      cam_slot_reg[cam_write_index] <= write_entry[SLOT_LO+:`BLN_SLOT_W];
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < CAM_ENTRIES; entry = entry + 1) begin : g_cam
      assign cam_match[entry] = cam_valid_reg[entry] && (cam_key_reg[entry] == compare_key) &&
                                (cam_msn_reg[entry] == compare_msn) && (cam_inc_reg[entry] == compare_inc);
      assign cam_slot[entry*`BLN_SLOT_W+:`BLN_SLOT_W] = cam_slot_reg[entry];
    end
  endgenerate

  assign cam_valid = cam_valid_reg;

endmodule
