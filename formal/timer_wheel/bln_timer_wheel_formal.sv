module bln_timer_wheel_formal #(
    parameter WAIT_LIMIT = 24,
    parameter ARMED_LIMIT = 2 * `BLN_N_SLOTS
) (
    input wire                   clk,
    input wire                   rst,
    input wire [           15:0] cfg_tick_cycles,
    input wire                   s_arm_valid,
    input wire                   s_arm_owner,
    input wire [`BLN_SLOT_W-1:0] s_arm_slot,
    input wire [`BLN_TIME_W-1:0] s_arm_deadline,
    input wire                   m_exp_ready,
    input wire                   watch_pick
);

  localparam TIME_W = `BLN_TIME_W;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam LINK_W = SLOT_W + 1;
  localparam LINKS = 2 * `BLN_N_SLOTS;

  wire [TIME_W-1:0] now;
  wire              s_arm_ready;
  wire              m_exp_valid;
  wire              m_exp_owner;
  wire [SLOT_W-1:0] m_exp_slot;
  wire [TIME_W-1:0] m_exp_time;
  wire              init_done;
  wire              busy;

  bln_timer_wheel u_wheel (
      .clk            (clk),
      .rst            (rst),
      .cfg_tick_cycles(cfg_tick_cycles),
      .now            (now),
      .s_arm_valid    (s_arm_valid),
      .s_arm_ready    (s_arm_ready),
      .s_arm_owner    (s_arm_owner),
      .s_arm_slot     (s_arm_slot),
      .s_arm_deadline (s_arm_deadline),
      .m_exp_valid    (m_exp_valid),
      .m_exp_ready    (m_exp_ready),
      .m_exp_owner    (m_exp_owner),
      .m_exp_slot     (m_exp_slot),
      .m_exp_time     (m_exp_time),
      .init_done      (init_done),
      .busy           (busy)
  );

  // environment
  reg started_reg = 1'b0;
  reg held_reg;
  reg [LINK_W+TIME_W-1:0] held_arm_reg;

  always @(posedge clk) begin
    started_reg  <= 1'b1;
    held_reg     <= !rst && s_arm_valid && !s_arm_ready;
    held_arm_reg <= {s_arm_owner, s_arm_slot, s_arm_deadline};
  end

  assume_reset_first :
  assume property (@(posedge clk) started_reg || rst);
  assume_arm_held :
  assume property (@(posedge clk)
      !held_reg || rst || (s_arm_valid && {s_arm_owner, s_arm_slot, s_arm_deadline} == held_arm_reg));

  // short ticks and deadlines near now keep expiries within the depth
  wire [TIME_W-1:0] arm_lead = s_arm_deadline - now;

  assume_short_tick :
  assume property (@(posedge clk) cfg_tick_cycles < 16'd3);
  assume_near_deadline :
  assume property (@(posedge clk) !s_arm_valid || arm_lead < 8 || arm_lead > {TIME_W{1'b1}} - 4);

  // armed links, a second arm of an armed link is dropped
  wire [LINK_W-1:0] arm_link = {s_arm_owner, s_arm_slot};
  wire [LINK_W-1:0] exp_link = {m_exp_owner, m_exp_slot};
  wire              arm_accept = s_arm_valid && s_arm_ready;
  wire              exp_taken = m_exp_valid && m_exp_ready;

  reg  [ LINKS-1:0] armed_reg;

  wire [ LINKS-1:0] arm_bit = {{(LINKS - 1) {1'b0}}, 1'b1} << arm_link;
  wire [ LINKS-1:0] exp_bit = {{(LINKS - 1) {1'b0}}, 1'b1} << exp_link;
  wire [ LINKS-1:0] armed_left = armed_reg & ~(exp_taken ? exp_bit : {LINKS{1'b0}});
  wire              arm_new = arm_accept && !armed_left[arm_link];

  // fewer timers at once keep the expiry latency within a bounded check
  reg [LINK_W:0] armed_count;
  integer link;

  always @(*) begin
    armed_count = {(LINK_W + 1) {1'b0}};
    for (link = 0; link < LINKS; link = link + 1) armed_count = armed_count + armed_left[link];
  end

  assume_armed_limit :
  assume property (@(posedge clk) rst || !arm_new || armed_count < ARMED_LIMIT);

  always @(posedge clk) begin
    if (rst) armed_reg <= {LINKS{1'b0}};
    else armed_reg <= armed_left | (arm_new ? arm_bit : {LINKS{1'b0}});
  end

  // one watched timer, picked among the arms, and the cycles it waits past its deadline with
  // neither an arm nor a stalled expiry in the way
  reg               watch_valid_reg;
  reg  [LINK_W-1:0] watch_link_reg;
  reg  [TIME_W-1:0] watch_deadline_reg;
  reg  [       5:0] watch_wait_reg;

  wire [TIME_W-1:0] watch_late = now - watch_deadline_reg;
  wire watch_overdue = watch_valid_reg && !watch_late[TIME_W-1];
  wire watch_done = watch_valid_reg && exp_taken && (exp_link == watch_link_reg);
  wire watch_start = !watch_valid_reg && arm_new && watch_pick;
  wire watch_held_off = arm_accept || (m_exp_valid && !m_exp_ready);

  always @(posedge clk) begin
    if (rst) begin
      watch_valid_reg <= 1'b0;
      watch_wait_reg  <= 6'd0;
    end else begin
      if (watch_start) begin
        watch_valid_reg    <= 1'b1;
        watch_link_reg     <= arm_link;
        watch_deadline_reg <= s_arm_deadline;
      end else if (watch_done) begin
        watch_valid_reg <= 1'b0;
      end
      if (watch_overdue && !watch_done && !watch_held_off) watch_wait_reg <= watch_wait_reg + 6'd1;
      else watch_wait_reg <= 6'd0;
    end
  end

  // proof properties
  p_expiry_armed :
  assert property (@(posedge clk) rst || !m_exp_valid || armed_reg[exp_link]);
  p_idle_empty :
  assert property (@(posedge clk) rst || busy || armed_reg == {LINKS{1'b0}});
  p_watch_expires :
  assert property (@(posedge clk) rst || watch_wait_reg < WAIT_LIMIT);

endmodule
