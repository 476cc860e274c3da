module bln_free_list_formal #(
    parameter OFFER_LIMIT = 3
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   pop,
    input wire                   push,
    input wire [`BLN_SLOT_W-1:0] push_slot
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam SLOTS = `BLN_N_SLOTS;

  wire              init_done;
  wire              avail;
  wire [SLOT_W-1:0] slot;

  bln_free_list u_free (
      .clk      (clk),
      .rst      (rst),
      .init_done(init_done),
      .pop      (pop),
      .avail    (avail),
      .slot     (slot),
      .push     (push),
      .push_slot(push_slot)
  );

  // environment
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk) started_reg || rst);

  // slots the list owes, all of them after reset
  reg  [  SLOTS-1:0] free_reg;
  reg  [      2:0] wait_reg;

  wire             handout = pop && avail;
  wire [SLOTS-1:0] pushed = push ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << push_slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] taken = handout ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] free_now = free_reg | pushed;
  wire             waiting = init_done && (free_reg != {SLOTS{1'b0}}) && !avail;

  always @(posedge clk) begin
    if (rst) begin
      free_reg <= {SLOTS{1'b1}};
      wait_reg <= 3'd0;
    end else begin
      free_reg <= free_now & ~taken;
      wait_reg <= waiting ? wait_reg + 3'd1 : 3'd0;
    end
  end

  // a slot comes back only after it was handed out
  assume_release_owned :
  assume property (@(posedge clk) rst || !push || !free_reg[push_slot]);

  // proof properties
  p_handout_owed :
  assert property (@(posedge clk) rst || !handout || free_now[slot]);
  p_offer_bound :
  assert property (@(posedge clk) rst || wait_reg < OFFER_LIMIT);

endmodule
