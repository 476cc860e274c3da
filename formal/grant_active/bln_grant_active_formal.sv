`include "bln_defs.vh"

module bln_grant_active_formal #(
    parameter ENTRIES = 8,
    parameter POS_W = 3,
    parameter SLOTS = 1 << `BLN_SLOT_W
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      update_valid,
    input wire                      remove_valid,
    input wire [         POS_W-1:0] remove_pos,
    input wire                      insert_valid,
    input wire [   `BLN_SLOT_W-1:0] insert_slot,
    input wire [`BLN_ARRIVAL_W-1:0] insert_arrival,
    input wire [    `BLN_KEY_W-1:0] insert_key,
    input wire                      insert_pending,
    input wire                      clear_valid,
    input wire [         POS_W-1:0] clear_pos
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam ARRIVAL_W = `BLN_ARRIVAL_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam KEY_W = `BLN_KEY_W;

  wire [        ENTRIES-1:0] valid;
  wire [        ENTRIES-1:0] pending;
  wire [ ENTRIES*SLOT_W-1:0] slot;
  wire [ENTRIES*ARRIVAL_W-1:0] arrival;
  wire [  ENTRIES*LEN_W-1:0] length;
  wire [  ENTRIES*LEN_W-1:0] received;
  wire [  ENTRIES*LEN_W-1:0] grant;
  wire [  ENTRIES*KEY_W-1:0] key;

  // compares as the scheduler's stage 5 makes them, against the set that the next apply changes
  reg  [        ENTRIES-1:0] key_lt;
  reg  [        ENTRIES-1:0] key_eq;
  reg  [        ENTRIES-1:0] arrival_lt;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      key_lt[entry]     = insert_key < key[entry*KEY_W+:KEY_W];
      key_eq[entry]     = insert_key == key[entry*KEY_W+:KEY_W];
      arrival_lt[entry] = insert_arrival < arrival[entry*ARRIVAL_W+:ARRIVAL_W];
    end
  end

  bln_grant_active #(
      .ENTRIES(ENTRIES),
      .POS_W  (POS_W)
  ) u_active (
      .clk              (clk),
      .rst              (rst),
      .update_valid     (update_valid),
      .remove_valid     (remove_valid),
      .remove_pos       (remove_pos),
      .insert_valid     (insert_valid),
      .insert_key_lt    (key_lt),
      .insert_key_eq    (key_eq),
      .insert_arrival_lt(arrival_lt),
      .insert_slot      (insert_slot),
      .insert_arrival   (insert_arrival),
      .insert_length    ({LEN_W{1'b0}}),
      .insert_received  ({LEN_W{1'b0}}),
      .insert_grant     ({LEN_W{1'b0}}),
      .insert_key       (insert_key),
      .insert_pending   (insert_pending),
      .clear_valid      (clear_valid),
      .clear_pos        (clear_pos),
      .valid            (valid),
      .pending          (pending),
      .slot             (slot),
      .arrival          (arrival),
      .length           (length),
      .received         (received),
      .grant            (grant),
      .key              (key)
  );

  // environment
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk) started_reg || rst);

  // membership as a bitmap over the slots
  reg [SLOTS-1:0] present;
  reg             sorted;
  reg             distinct;
  integer other;

  always @(*) begin
    present  = {SLOTS{1'b0}};
    sorted   = 1'b1;
    distinct = 1'b1;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (valid[entry]) present = present | ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot[entry*SLOT_W+:SLOT_W]);
      if (entry + 1 < ENTRIES) begin
        if (valid[(entry+1)%ENTRIES] && !valid[entry]) sorted = 1'b0;
        if (valid[(entry+1)%ENTRIES] && valid[entry]) begin
          if (key[entry*KEY_W+:KEY_W] > key[((entry+1)%ENTRIES)*KEY_W+:KEY_W]) sorted = 1'b0;
          if (key[entry*KEY_W+:KEY_W] == key[((entry+1)%ENTRIES)*KEY_W+:KEY_W] &&
              arrival[entry*ARRIVAL_W+:ARRIVAL_W] > arrival[((entry+1)%ENTRIES)*ARRIVAL_W+:ARRIVAL_W])
            sorted = 1'b0;
        end
      end
      for (other = entry + 1; other < ENTRIES; other = other + 1) begin
        if (valid[entry] && valid[other] && slot[entry*SLOT_W+:SLOT_W] == slot[other*SLOT_W+:SLOT_W])
          distinct = 1'b0;
      end
    end
  end

  // the scheduler's contract: it removes a held entry, inserts into a place that is or becomes
  // free, and inserts only a slot that the set does not keep
  wire [SLOT_W-1:0] removed_slot = slot[remove_pos*SLOT_W+:SLOT_W];
  wire [SLOTS-1:0] removed = remove_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << removed_slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] inserted = insert_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << insert_slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] kept = present & ~removed;

  assume_update_kind :
  assume property (@(posedge clk) !update_valid || remove_valid || insert_valid);
  assume_remove_held :
  assume property (@(posedge clk) !(update_valid && remove_valid) || valid[remove_pos]);
  assume_insert_room :
  assume property (@(posedge clk) !(update_valid && insert_valid && !remove_valid) || !valid[ENTRIES-1]);
  assume_insert_new :
  assume property (@(posedge clk) !(update_valid && insert_valid) || (kept & inserted) == {SLOTS{1'b0}});

  // expected membership after each cycle
  reg [SLOTS-1:0] expected_reg;
  reg             checked_reg;

  always @(posedge clk) begin
    if (rst) begin
      checked_reg <= 1'b0;
    end else begin
      checked_reg  <= 1'b1;
      expected_reg <= update_valid ? (kept | inserted) : present;
    end
  end

  // proof properties
  p_sorted :
  assert property (@(posedge clk) rst || sorted);
  p_distinct :
  assert property (@(posedge clk) rst || distinct);
  p_membership :
  assert property (@(posedge clk) rst || !checked_reg || present == expected_reg);

endmodule
