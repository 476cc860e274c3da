`include "bln_defs.vh"

module bln_rx_forward #(
    parameter INDEX_W     = 9,
    parameter CAM_ENTRIES = 16
) (
    input  wire                               clk,
    // operation at stage 2
    input  wire                               s2_valid,
    input  wire                               s2_lookup,
    input  wire                               s2_release,
    // the key, msn and incarnation equal those of the operation at stage 4, compared a stage early
    input  wire                               s2_key_match,
    input  wire [                INDEX_W-1:0] s2_index0,
    input  wire [                INDEX_W-1:0] s2_index1,
    input  wire [             `BLN_LOC_W-1:0] s2_rel_loc,
    input  wire [            `BLN_SLOT_W-1:0] s2_rel_slot,
    input  wire [                        3:0] way_valid,
    input  wire [                        3:0] way_match,
    input  wire [          4*`BLN_SLOT_W-1:0] way_slot,
    input  wire [            CAM_ENTRIES-1:0] cam_valid,
    input  wire [            CAM_ENTRIES-1:0] cam_match,
    input  wire [CAM_ENTRIES*`BLN_SLOT_W-1:0] cam_slot,
    // operation at stage 3
    input  wire                               s3_lookup,
    input  wire                               s3_release,
    input  wire                               s3_key_match,
    input  wire [                INDEX_W-1:0] s3_index0,
    input  wire [                INDEX_W-1:0] s3_index1,
    input  wire [             `BLN_LOC_W-1:0] s3_rel_loc,
    input  wire [            `BLN_SLOT_W-1:0] s3_rel_slot,
    // write at stage 4
    input  wire                               writer,
    input  wire                               writer_insert,
    input  wire [             `BLN_LOC_W-1:0] writer_loc,
    input  wire [            `BLN_SLOT_W-1:0] writer_slot,
    // lookup result at stage 3
    output reg                                hit,
    output reg  [             `BLN_LOC_W-1:0] hit_loc,
    output reg  [            `BLN_SLOT_W-1:0] hit_slot,
    output reg  [                        3:0] occupied,
    output reg                                release_ok
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam LOC_W = `BLN_LOC_W;

  integer way;
  integer entry;

  // stage 2 read result
  wire [1:0] rel_way2 = {s2_rel_loc[`BLN_LOC_BANK], s2_rel_loc[`BLN_LOC_WAY]};
  wire [3:0] rel_cam2 = s2_rel_loc[3:0];

  reg read_hit;
  reg [LOC_W-1:0] read_loc;
  reg [SLOT_W-1:0] read_slot;
  reg read_release_ok;

  always @(*) begin
    read_hit  = 1'b0;
    read_loc  = {LOC_W{1'b0}};
    read_slot = {SLOT_W{1'b0}};
    for (entry = CAM_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (cam_match[entry]) begin
        read_hit  = 1'b1;
        read_loc  = {1'b1, 7'd0, entry[3:0]};
        read_slot = cam_slot[entry*SLOT_W+:SLOT_W];
      end
    end
    for (way = 3; way >= 0; way = way - 1) begin
      if (way_match[way]) begin
        read_hit  = 1'b1;
        read_loc  = {1'b0, way[1], way[0], (way < 2) ? s2_index0 : s2_index1};
        read_slot = way_slot[way*SLOT_W+:SLOT_W];
      end
    end

    read_release_ok = 1'b0;
    for (entry = 0; entry < CAM_ENTRIES; entry = entry + 1) begin
      if (s2_rel_loc[`BLN_LOC_CAM] && rel_cam2 == entry[3:0])
        read_release_ok = cam_valid[entry] && (cam_slot[entry*SLOT_W+:SLOT_W] == s2_rel_slot);
    end
    for (way = 0; way < 4; way = way + 1) begin
      if (!s2_rel_loc[`BLN_LOC_CAM] && rel_way2 == way[1:0])
        read_release_ok = way_valid[way] && (way_slot[way*SLOT_W+:SLOT_W] == s2_rel_slot);
    end
  end

  // the write at stage 4 is merged twice: at stage 2 it is the write the ram read missed, at
  // stage 3 it is the decision of the next older operation
  wire writer_key_match2 = writer_insert && s2_key_match;
  wire writer_key_match3 = writer_insert && s3_key_match;

  reg hit2;
  reg [LOC_W-1:0] loc2;
  reg [SLOT_W-1:0] slot2;
  reg [3:0] occupied2;
  reg release_ok2;
  reg [4*LOC_W-1:0] ways2;

  always @(*) begin
    ways2 = {{3'b011, s2_index1}, {3'b010, s2_index1}, {3'b001, s2_index0}, {3'b000, s2_index0}};
    hit2 = s2_lookup && read_hit;
    loc2 = read_loc;
    slot2 = read_slot;
    occupied2 = way_valid;
    release_ok2 = read_release_ok;
    if (writer && s2_lookup) begin
      if (writer_key_match2) begin
        hit2  = 1'b1;
        loc2  = writer_loc;
        slot2 = writer_slot;
      end
      if (!writer_insert && hit2 && loc2 == writer_loc) hit2 = 1'b0;
      for (way = 0; way < 4; way = way + 1) if (writer_loc == ways2[way*LOC_W+:LOC_W]) occupied2[way] = writer_insert;
    end
    if (writer && s2_release && writer_loc == s2_rel_loc) release_ok2 = writer_insert && writer_slot == s2_rel_slot;
  end

  reg hit3_reg;
  reg [LOC_W-1:0] loc3_reg;
  reg [SLOT_W-1:0] slot3_reg;
  reg [3:0] occupied3_reg;
  reg release_ok3_reg;

  always @(posedge clk) begin
    if (s2_valid) begin
      hit3_reg <= hit2;
      loc3_reg <= loc2;
      slot3_reg <= slot2;
      occupied3_reg <= occupied2;
      release_ok3_reg <= release_ok2;
    end
  end

  reg [4*LOC_W-1:0] ways3;

  always @(*) begin
    ways3 = {{3'b011, s3_index1}, {3'b010, s3_index1}, {3'b001, s3_index0}, {3'b000, s3_index0}};
    hit = hit3_reg;
    hit_loc = loc3_reg;
    hit_slot = slot3_reg;
    occupied = occupied3_reg;
    release_ok = release_ok3_reg;
    if (writer && s3_lookup) begin
      if (writer_key_match3) begin
        hit = 1'b1;
        hit_loc = writer_loc;
        hit_slot = writer_slot;
      end
      if (!writer_insert && hit && hit_loc == writer_loc) hit = 1'b0;
      for (way = 0; way < 4; way = way + 1) if (writer_loc == ways3[way*LOC_W+:LOC_W]) occupied[way] = writer_insert;
    end
    if (writer && s3_release && writer_loc == s3_rel_loc) release_ok = writer_insert && writer_slot == s3_rel_slot;
  end

endmodule
