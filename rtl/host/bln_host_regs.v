`include "bln_defs.vh"

module bln_host_regs (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [                11:2] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [                11:2] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    input  wire                        init_done,
    input  wire                        idle,
    input  wire                        ev_rx_header,
    input  wire                        ev_tx_header,
    input  wire [                 1:0] ev_busy_sent,
    input  wire [                 1:0] ev_data_dropped,
    input  wire [                 2:0] ev_ctrl_dropped,
    input  wire                        ev_retransmitted,
    input  wire                        ev_inc_mismatch,
    input  wire                        ev_stale_inc,
    input  wire [     `BLN_MALF_N-1:0] ev_malformed,
    input  wire                        host_rx_delivered,
    input  wire                        host_tx_completed,
    input  wire                        host_bad_command,
    input  wire                        host_cmd_consumed,
    input  wire [                 3:0] host_cpl_written,
    input  wire                        host_cmd_read_error,
    input  wire                        host_cpl_write_error,
    output wire                        cfg_enable,
    output wire [    `BLN_EP_ID_W-1:0] cfg_local_id,
    output wire [      `BLN_INC_W-1:0] cfg_incarnation,
    output wire [  `BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    output wire [  `BLN_MSG_LEN_W-1:0] cfg_grant_window,
    output wire [  `BLN_MSG_LEN_W-1:0] cfg_grant_quantum,
    output wire [     `BLN_PRIO_W-1:0] cfg_prio_split,
    output wire [7*`BLN_MSG_LEN_W-1:0] cfg_cutoff,
    output wire [                10:0] cfg_inbound_limit,
    output wire [                 3:0] cfg_data_gap,
    output wire [                15:0] cfg_tick_cycles,
    output wire [     `BLN_TIME_W-1:0] cfg_resend_timeout,
    output wire [                 7:0] cfg_resend_rounds,
    output wire [     `BLN_TIME_W-1:0] cfg_probe_timeout,
    output wire [                 7:0] cfg_probe_limit,
    output wire [     `BLN_TIME_W-1:0] cfg_backoff,
    output wire [                 7:0] cfg_busy_limit,
    output wire [     `BLN_TIME_W-1:0] cfg_tombstone,
    output wire [     `BLN_TIME_W-1:0] cfg_hole_timeout,
    output wire [     `BLN_ADDR_W-1:0] cmd_base,
    output wire [                 4:0] cmd_size,
    output wire [                16:0] cmd_prod,
    output wire [     `BLN_ADDR_W-1:0] cpl_base,
    output wire [                 4:0] cpl_size,
    output wire [                16:0] cpl_cons,
    output wire                        cmd_read_err,
    output wire                        irq
);

  // register map, byte addresses
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_CTRL = 12'h004;
  localparam [11:0] ADDR_STATUS = 12'h008;
  localparam [11:0] ADDR_ERROR = 12'h00C;
  localparam [11:0] ADDR_LOCAL_ID = 12'h010;
  localparam [11:0] ADDR_INCARNATION = 12'h014;
  localparam [11:0] ADDR_UNSCHED_BYTES = 12'h018;
  localparam [11:0] ADDR_GRANT_WINDOW = 12'h01C;
  localparam [11:0] ADDR_GRANT_QUANTUM = 12'h020;
  localparam [11:0] ADDR_PRIO_SPLIT = 12'h024;
  localparam [11:0] ADDR_CUTOFF = 12'h028;
  localparam [11:0] ADDR_INBOUND_LIMIT = 12'h044;
  localparam [11:0] ADDR_DATA_GAP = 12'h048;
  localparam [11:0] ADDR_TICK_CYCLES = 12'h04C;
  localparam [11:0] ADDR_RESEND_TIMEOUT = 12'h050;
  localparam [11:0] ADDR_RESEND_ROUNDS = 12'h054;
  localparam [11:0] ADDR_PROBE_TIMEOUT = 12'h058;
  localparam [11:0] ADDR_PROBE_LIMIT = 12'h05C;
  localparam [11:0] ADDR_BACKOFF = 12'h060;
  localparam [11:0] ADDR_BUSY_LIMIT = 12'h064;
  localparam [11:0] ADDR_TOMBSTONE = 12'h068;
  localparam [11:0] ADDR_HOLE_TIMEOUT = 12'h06C;
  localparam [11:0] ADDR_CMD_BASE_LO = 12'h080;
  localparam [11:0] ADDR_CMD_BASE_HI = 12'h084;
  localparam [11:0] ADDR_CMD_SIZE = 12'h088;
  localparam [11:0] ADDR_CMD_PROD = 12'h08C;
  localparam [11:0] ADDR_CMD_CONS = 12'h090;
  localparam [11:0] ADDR_CPL_BASE_LO = 12'h0A0;
  localparam [11:0] ADDR_CPL_BASE_HI = 12'h0A4;
  localparam [11:0] ADDR_CPL_SIZE = 12'h0A8;
  localparam [11:0] ADDR_CPL_PROD = 12'h0AC;
  localparam [11:0] ADDR_CPL_CONS = 12'h0B0;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h0C0;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h0C4;
  localparam [11:0] ADDR_IRQ_THRESHOLD = 12'h0C8;
  localparam [11:0] ADDR_STATS = 12'h100;
  localparam [11:0] ADDR_MALFORMED = 12'h140;

  localparam [31:0] ID_VALUE = 32'h424C4E01;
  localparam [1:0] RESP_OKAY = 2'b00;

  // counter order
  localparam STATS = 11;
  localparam COUNTERS = STATS + `BLN_MALF_N + 2;
  localparam COUNTER_CMD_CONS = COUNTERS - 2;
  localparam COUNTER_CPL_PROD = COUNTERS - 1;
  localparam COUNTER_INDEX_W = 5;
  localparam COUNTER_SLOTS = 32;
  localparam REGISTER_WORDS = 64;
  localparam [9:0] STAT_WORDS = STATS;
  localparam [9:0] MALFORMED_WORDS = `BLN_MALF_N;
  localparam [COUNTER_INDEX_W-1:0] MALFORMED_FIRST = STATS;

  localparam [20:0] CUTOFF_RESET_0 = 21'd1024;
  localparam [20:0] CUTOFF_RESET_1 = 21'd8192;
  localparam [20:0] CUTOFF_RESET_2 = 21'd65536;
  localparam [20:0] CUTOFF_RESET_3 = 21'd1048576;
  localparam [4:0] RING_SIZE_MIN = 5'd4;
  localparam [4:0] RING_SIZE_MAX = 5'd16;

  // the timer registers hold 15 bits, so that every deadline armed from them stays within half the serial range
  localparam TIMER_W = `BLN_TIME_W - 1;

  localparam [1:0] READ_IDLE = 2'd0;
  localparam [1:0] READ_LOW = 2'd1;
  localparam [1:0] READ_HIGH = 2'd2;
  localparam [1:0] READ_DONE = 2'd3;

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strobe;
    begin
      merge = (old & ~{{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}}) |
              (data & {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}});
    end
  endfunction

  function [4:0] ring_size;
    input [4:0] value;
    begin
      if (value < RING_SIZE_MIN) ring_size = RING_SIZE_MIN;
      else if (value > RING_SIZE_MAX) ring_size = RING_SIZE_MAX;
      else ring_size = value;
    end
  endfunction

  // write channel
  reg        aw_held_reg;
  reg [11:2] aw_addr_reg;
  reg        w_held_reg;
  reg [31:0] w_data_reg;
  reg [ 3:0] w_strobe_reg;
  reg        b_valid_reg;
  reg        aw_ready_reg;
  reg        w_ready_reg;

  // readies and valids fall in the first cycle of a reset, before their flops clear
  assign s_axil_awready = aw_ready_reg && !rst;
  assign s_axil_wready  = w_ready_reg && !rst;
  assign s_axil_bvalid  = b_valid_reg && !rst;
  assign s_axil_bresp   = RESP_OKAY;

  wire write_apply = aw_held_reg && w_held_reg && !b_valid_reg;
  wire [9:0] write_word = aw_addr_reg;
  wire [2:0] clear_bits = w_data_reg[2:0] & {3{w_strobe_reg[0]}};
  wire aw_held_next = !write_apply && (aw_held_reg || (s_axil_awvalid && s_axil_awready));
  wire w_held_next = !write_apply && (w_held_reg || (s_axil_wvalid && s_axil_wready));

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg  <= 1'b0;
      w_held_reg   <= 1'b0;
      b_valid_reg  <= 1'b0;
      aw_ready_reg <= 1'b0;
      w_ready_reg  <= 1'b0;
    end else begin
      aw_held_reg  <= aw_held_next;
      w_held_reg   <= w_held_next;
      aw_ready_reg <= !aw_held_next;
      w_ready_reg  <= !w_held_next;
      if (write_apply) b_valid_reg <= 1'b1;
      else if (s_axil_bready) b_valid_reg <= 1'b0;
    end
  end

  // transfer capture
  wire aw_clk;
  wire w_clk;

  bln_clock_gate u_aw_gate (
      .clk    (clk),
      .en     (s_axil_awvalid && s_axil_awready),
      .test_en(1'b0),
      .gclk   (aw_clk)
  );

  bln_clock_gate u_w_gate (
      .clk    (clk),
      .en     (s_axil_wvalid && s_axil_wready),
      .test_en(1'b0),
      .gclk   (w_clk)
  );

  always @(posedge aw_clk) begin
    aw_addr_reg <= s_axil_awaddr;
  end

  always @(posedge w_clk) begin
    w_data_reg   <= s_axil_wdata;
    w_strobe_reg <= s_axil_wstrb;
  end


  // configuration registers
  reg [31:0] register_value[0:REGISTER_WORDS-1];
  reg enable_reg;
  reg [9:0] local_id_reg;
  reg [15:0] incarnation_reg;
  reg [20:0] unsched_bytes_reg;
  reg [20:0] grant_window_reg;
  reg [20:0] grant_quantum_reg;
  reg [2:0] prio_split_reg;
  reg [20:0] cutoff_reg[0:6];
  reg [10:0] inbound_limit_reg;
  reg [3:0] data_gap_reg;
  reg [15:0] tick_cycles_reg;
  reg [TIMER_W-1:0] resend_timeout_reg;
  reg [7:0] resend_rounds_reg;
  reg [TIMER_W-1:0] probe_timeout_reg;
  reg [7:0] probe_limit_reg;
  reg [TIMER_W-1:0] backoff_reg;
  reg [7:0] busy_limit_reg;
  reg [TIMER_W-1:0] tombstone_reg;
  reg [TIMER_W-1:0] hole_timeout_reg;
  reg [31:5] cmd_base_lo_reg;
  reg [31:0] cmd_base_hi_reg;
  reg [4:0] cmd_size_reg;
  reg [31:0] cmd_prod_reg;
  reg [31:5] cpl_base_lo_reg;
  reg [31:0] cpl_base_hi_reg;
  reg [4:0] cpl_size_reg;
  reg [31:0] cpl_cons_reg;
  reg [1:0] irq_enable_reg;
  reg [15:0] irq_threshold_reg;

  wire [31:0] write_old = (write_word[9:6] == 4'd0) ? register_value[write_word[5:0]] : 32'd0;
  wire [31:0] written = merge(write_old, w_data_reg, w_strobe_reg);
  integer cutoff;

  // register groups, each gated by a write into its span
  localparam GROUPS = 6;
  localparam GROUP_SETTINGS = 0;
  localparam GROUP_CUTOFF = 1;
  localparam GROUP_TIMERS = 2;
  localparam GROUP_CMD_RING = 3;
  localparam GROUP_CPL_RING = 4;
  localparam GROUP_IRQ = 5;

  function in_span;
    input [9:0] word;
    input [11:0] first;
    input [11:0] last;
    begin
      in_span = ({word, 2'b00} >= first) && ({word, 2'b00} <= last);
    end
  endfunction

  wire [GROUPS-1:0] group_write;
  wire [GROUPS-1:0] group_clk;

  assign group_write[GROUP_SETTINGS] = in_span(write_word, ADDR_CTRL, ADDR_PRIO_SPLIT);
  assign group_write[GROUP_CUTOFF]   = in_span(write_word, ADDR_CUTOFF, ADDR_CUTOFF + 12'd24);
  assign group_write[GROUP_TIMERS]   = in_span(write_word, ADDR_INBOUND_LIMIT, ADDR_HOLE_TIMEOUT);
  assign group_write[GROUP_CMD_RING] = in_span(write_word, ADDR_CMD_BASE_LO, ADDR_CMD_PROD);
  assign group_write[GROUP_CPL_RING] = in_span(write_word, ADDR_CPL_BASE_LO, ADDR_CPL_CONS);
  assign group_write[GROUP_IRQ]      = in_span(write_word, ADDR_IRQ_ENABLE, ADDR_IRQ_THRESHOLD);

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      bln_clock_gate u_gate (
          .clk    (clk),
          .en     (rst || (write_apply && group_write[group])),
          .test_en(1'b0),
          .gclk   (group_clk[group])
      );
    end
  endgenerate

  always @(posedge group_clk[GROUP_SETTINGS]) begin
    if (rst) begin
      enable_reg        <= 1'b0;
      local_id_reg      <= 10'd0;
      incarnation_reg   <= 16'd0;
      unsched_bytes_reg <= 21'd98304;
      grant_window_reg  <= 21'd98304;
      grant_quantum_reg <= 21'd16384;
      prio_split_reg    <= 3'd4;
    end else if (write_apply) begin
      if ((write_word == ADDR_CTRL[11:2])) enable_reg <= written[0];
      // identity is held while the engine runs
      if ((write_word == ADDR_LOCAL_ID[11:2]) && !enable_reg) local_id_reg <= written[9:0];
      if ((write_word == ADDR_INCARNATION[11:2]) && !enable_reg) incarnation_reg <= written[15:0];
      if ((write_word == ADDR_UNSCHED_BYTES[11:2])) unsched_bytes_reg <= written[20:0];
      if ((write_word == ADDR_GRANT_WINDOW[11:2])) grant_window_reg <= written[20:0];
      if ((write_word == ADDR_GRANT_QUANTUM[11:2])) grant_quantum_reg <= written[20:0];
      if ((write_word == ADDR_PRIO_SPLIT[11:2])) prio_split_reg <= written[2:0];
    end
  end

  always @(posedge group_clk[GROUP_CUTOFF]) begin
    if (rst) begin
      cutoff_reg[0] <= CUTOFF_RESET_0;
      cutoff_reg[1] <= CUTOFF_RESET_1;
      cutoff_reg[2] <= CUTOFF_RESET_2;
      cutoff_reg[3] <= CUTOFF_RESET_3;
      cutoff_reg[4] <= CUTOFF_RESET_3;
      cutoff_reg[5] <= CUTOFF_RESET_3;
      cutoff_reg[6] <= CUTOFF_RESET_3;
    end else if (write_apply) begin
      for (cutoff = 0; cutoff < 7; cutoff = cutoff + 1) begin
        if (write_word == ADDR_CUTOFF[11:2] + cutoff[9:0]) cutoff_reg[cutoff] <= written[20:0];
      end
    end
  end

  always @(posedge group_clk[GROUP_TIMERS]) begin
    if (rst) begin
      inbound_limit_reg  <= 11'd1024;
      data_gap_reg       <= 4'd2;
      tick_cycles_reg    <= 16'd107;
      resend_timeout_reg <= 15'd100;
      resend_rounds_reg  <= 8'd8;
      probe_timeout_reg  <= 15'd15;
      probe_limit_reg    <= 8'd8;
      backoff_reg        <= 15'd10;
      busy_limit_reg     <= 8'd16;
      tombstone_reg      <= 15'd368;
      hole_timeout_reg   <= 15'd384;
    end else if (write_apply) begin
      if ((write_word == ADDR_INBOUND_LIMIT[11:2])) inbound_limit_reg <= written[10:0];
      if ((write_word == ADDR_DATA_GAP[11:2])) data_gap_reg <= written[3:0];
      if ((write_word == ADDR_TICK_CYCLES[11:2])) tick_cycles_reg <= written[15:0];
      if ((write_word == ADDR_RESEND_TIMEOUT[11:2])) resend_timeout_reg <= written[TIMER_W-1:0];
      if ((write_word == ADDR_RESEND_ROUNDS[11:2])) resend_rounds_reg <= written[7:0];
      if ((write_word == ADDR_PROBE_TIMEOUT[11:2])) probe_timeout_reg <= written[TIMER_W-1:0];
      if ((write_word == ADDR_PROBE_LIMIT[11:2])) probe_limit_reg <= written[7:0];
      if ((write_word == ADDR_BACKOFF[11:2])) backoff_reg <= written[TIMER_W-1:0];
      if ((write_word == ADDR_BUSY_LIMIT[11:2])) busy_limit_reg <= written[7:0];
      if ((write_word == ADDR_TOMBSTONE[11:2])) tombstone_reg <= written[TIMER_W-1:0];
      if ((write_word == ADDR_HOLE_TIMEOUT[11:2])) hole_timeout_reg <= written[TIMER_W-1:0];
    end
  end

  always @(posedge group_clk[GROUP_CMD_RING]) begin
    if (rst) begin
      cmd_base_lo_reg <= 27'd0;
      cmd_base_hi_reg <= 32'd0;
      cmd_size_reg    <= 5'd0;
      cmd_prod_reg    <= 32'd0;
    end else if (write_apply) begin
      if ((write_word == ADDR_CMD_BASE_LO[11:2])) cmd_base_lo_reg <= written[31:5];
      if ((write_word == ADDR_CMD_BASE_HI[11:2])) cmd_base_hi_reg <= written;
      if ((write_word == ADDR_CMD_SIZE[11:2])) cmd_size_reg <= written[4:0];
      if ((write_word == ADDR_CMD_PROD[11:2])) cmd_prod_reg <= written;
    end
  end

  always @(posedge group_clk[GROUP_CPL_RING]) begin
    if (rst) begin
      cpl_base_lo_reg <= 27'd0;
      cpl_base_hi_reg <= 32'd0;
      cpl_size_reg    <= 5'd0;
      cpl_cons_reg    <= 32'd0;
    end else if (write_apply) begin
      if ((write_word == ADDR_CPL_BASE_LO[11:2])) cpl_base_lo_reg <= written[31:5];
      if ((write_word == ADDR_CPL_BASE_HI[11:2])) cpl_base_hi_reg <= written;
      if ((write_word == ADDR_CPL_SIZE[11:2])) cpl_size_reg <= written[4:0];
      if ((write_word == ADDR_CPL_CONS[11:2])) cpl_cons_reg <= written;
    end
  end

  always @(posedge group_clk[GROUP_IRQ]) begin
    if (rst) begin
      irq_enable_reg    <= 2'd0;
      irq_threshold_reg <= 16'd1;
    end else if (write_apply) begin
      if ((write_word == ADDR_IRQ_ENABLE[11:2])) irq_enable_reg <= written[1:0];
      if ((write_word == ADDR_IRQ_THRESHOLD[11:2])) irq_threshold_reg <= written[15:0];
    end
  end

  // events, registered once at the edge of the block
  reg                   rx_header_reg;
  reg                   tx_header_reg;
  reg [            1:0] busy_sent_reg;
  reg [            1:0] data_dropped_reg;
  reg [            2:0] ctrl_dropped_reg;
  reg                   retransmitted_reg;
  reg                   inc_mismatch_reg;
  reg                   stale_inc_reg;
  reg [`BLN_MALF_N-1:0] malformed_reg;
  reg                   rx_delivered_reg;
  reg                   tx_completed_reg;
  reg                   bad_command_reg;
  reg                   cmd_consumed_reg;
  reg [            3:0] cpl_written_reg;
  reg                   cmd_read_error_reg;
  reg                   cpl_write_error_reg;

  // event flops, clocked while an event arrives or is held
  wire event_in = ev_rx_header || ev_tx_header || (|ev_busy_sent) || (|ev_data_dropped) || (|ev_ctrl_dropped) ||
      ev_retransmitted || ev_inc_mismatch || ev_stale_inc || (|ev_malformed) || host_rx_delivered ||
      host_tx_completed || host_bad_command || host_cmd_consumed || (|host_cpl_written) ||
      host_cmd_read_error || host_cpl_write_error;
  wire event_held = rx_header_reg || tx_header_reg || (|busy_sent_reg) || (|data_dropped_reg) ||
      (|ctrl_dropped_reg) || retransmitted_reg || inc_mismatch_reg || stale_inc_reg || (|malformed_reg) ||
      rx_delivered_reg || tx_completed_reg || bad_command_reg || cmd_consumed_reg || (|cpl_written_reg) ||
      cmd_read_error_reg || cpl_write_error_reg;
  wire event_clk;

  bln_clock_gate u_event_gate (
      .clk    (clk),
      .en     (rst || event_in || event_held),
      .test_en(1'b0),
      .gclk   (event_clk)
  );

  always @(posedge event_clk) begin
    if (rst) begin
      rx_header_reg       <= 1'b0;
      tx_header_reg       <= 1'b0;
      busy_sent_reg       <= 2'd0;
      data_dropped_reg    <= 2'd0;
      ctrl_dropped_reg    <= 3'd0;
      retransmitted_reg   <= 1'b0;
      inc_mismatch_reg    <= 1'b0;
      stale_inc_reg       <= 1'b0;
      malformed_reg       <= {`BLN_MALF_N{1'b0}};
      rx_delivered_reg    <= 1'b0;
      tx_completed_reg    <= 1'b0;
      bad_command_reg     <= 1'b0;
      cmd_consumed_reg    <= 1'b0;
      cpl_written_reg     <= 4'd0;
      cmd_read_error_reg  <= 1'b0;
      cpl_write_error_reg <= 1'b0;
    end else begin
      rx_header_reg       <= ev_rx_header;
      tx_header_reg       <= ev_tx_header;
      busy_sent_reg       <= ev_busy_sent;
      data_dropped_reg    <= ev_data_dropped;
      ctrl_dropped_reg    <= ev_ctrl_dropped;
      retransmitted_reg   <= ev_retransmitted;
      inc_mismatch_reg    <= ev_inc_mismatch;
      stale_inc_reg       <= ev_stale_inc;
      malformed_reg       <= ev_malformed;
      rx_delivered_reg    <= host_rx_delivered;
      tx_completed_reg    <= host_tx_completed;
      bad_command_reg     <= host_bad_command;
      cmd_consumed_reg    <= host_cmd_consumed;
      cpl_written_reg     <= host_cpl_written;
      cmd_read_error_reg  <= host_cmd_read_error;
      cpl_write_error_reg <= host_cpl_write_error;
    end
  end

  // counters
  wire [2*STATS-1:0] stat_inc = {
    1'b0,
    bad_command_reg,
    1'b0,
    stale_inc_reg,
    1'b0,
    inc_mismatch_reg,
    1'b0,
    retransmitted_reg,
    {1'b0, ctrl_dropped_reg[0]} + {1'b0, ctrl_dropped_reg[1]} + {1'b0, ctrl_dropped_reg[2]},
    {1'b0, data_dropped_reg[0]} + {1'b0, data_dropped_reg[1]},
    {1'b0, busy_sent_reg[0]} + {1'b0, busy_sent_reg[1]},
    1'b0,
    tx_completed_reg,
    1'b0,
    rx_delivered_reg,
    1'b0,
    tx_header_reg,
    1'b0,
    rx_header_reg
  };
  wire [15:0] count_low[0:COUNTER_SLOTS-1];
  wire [15:0] count_high[0:COUNTER_SLOTS-1];

  genvar counter;
  generate
    for (counter = 0; counter < STATS; counter = counter + 1) begin : g_stat
      bln_host_counter #(
          .INC_W(2)
      ) u_counter (
          .clk (clk),
          .rst (rst),
          .inc (stat_inc[2*counter+:2]),
          .low (count_low[counter]),
          .high(count_high[counter])
      );
    end

    for (counter = 0; counter < `BLN_MALF_N; counter = counter + 1) begin : g_malformed
      bln_host_counter #(
          .INC_W(1)
      ) u_counter (
          .clk (clk),
          .rst (rst),
          .inc (malformed_reg[counter]),
          .low (count_low[STATS+counter]),
          .high(count_high[STATS+counter])
      );
    end
  endgenerate

  // unused counter slots read 0
  generate
    for (counter = COUNTERS; counter < COUNTER_SLOTS; counter = counter + 1) begin : g_spare
      assign count_low[counter]  = 16'd0;
      assign count_high[counter] = 16'd0;
    end
  endgenerate

  bln_host_counter #(
      .INC_W(1)
  ) u_cmd_cons (
      .clk (clk),
      .rst (rst),
      .inc (cmd_consumed_reg),
      .low (count_low[COUNTER_CMD_CONS]),
      .high(count_high[COUNTER_CMD_CONS])
  );

  bln_host_counter #(
      .INC_W(4)
  ) u_cpl_prod (
      .clk (clk),
      .rst (rst),
      .inc (cpl_written_reg),
      .low (count_low[COUNTER_CPL_PROD]),
      .high(count_high[COUNTER_CPL_PROD])
  );

  // error and interrupt status
  reg [2:0] error_reg;
  reg [1:0] irq_status_reg;
  reg [15:0] irq_count_reg;
  reg irq_reg;

  wire [2:0] error_set = {bad_command_reg, cpl_write_error_reg, cmd_read_error_reg};
  wire [2:0] error_clear = (write_apply && write_word == ADDR_ERROR[11:2]) ? clear_bits[2:0] : 3'd0;
  wire [ 1:0] status_clear = (write_apply && write_word == ADDR_IRQ_STATUS[11:2]) ? clear_bits[1:0] : 2'd0;
  wire [15:0] threshold = (irq_threshold_reg == 16'd0) ? 16'd1 : irq_threshold_reg;
  wire [16:0] irq_count_sum = {1'b0, irq_count_reg} + {13'd0, cpl_written_reg};
  // a clear acts only on a set bit, so entries counted before the bit rose are never lost
  wire cpl_clear = status_clear[0] && irq_status_reg[0];
  wire cpl_set = (irq_count_reg >= threshold) && !cpl_clear;
  wire error_event = |error_set;

  always @(posedge clk) begin
    if (rst) begin
      error_reg      <= 3'd0;
      irq_status_reg <= 2'd0;
      irq_reg        <= 1'b0;
    end else begin
      error_reg         <= (error_reg & ~error_clear) | error_set;
      irq_status_reg[0] <= (irq_status_reg[0] && !cpl_clear) || cpl_set;
      irq_status_reg[1] <= (irq_status_reg[1] && !status_clear[1]) || error_event;
      irq_reg           <= |(irq_status_reg & irq_enable_reg);
    end
  end

  wire irq_count_clk;

  bln_clock_gate u_irq_count_gate (
      .clk    (clk),
      .en     (rst || cpl_clear || (|cpl_written_reg)),
      .test_en(1'b0),
      .gclk   (irq_count_clk)
  );

  always @(posedge irq_count_clk) begin
    if (rst) irq_count_reg <= 16'd0;
    else if (cpl_clear) irq_count_reg <= {12'd0, cpl_written_reg};
    else if (|cpl_written_reg) irq_count_reg <= irq_count_sum[16] ? 16'hFFFF : irq_count_sum[15:0];
  end

  assign irq = irq_reg && !rst;
  assign cmd_read_err = error_reg[0];

  // read channel
  // a counter's low half is taken one cycle before its high half, which pairs them consistently
  reg [1:0] read_state_reg;
  reg [11:2] read_addr_reg;
  reg [31:0] read_data_reg;

  integer register_word;

  always @(*) begin
    for (register_word = 0; register_word < REGISTER_WORDS; register_word = register_word + 1) begin
      register_value[register_word] = 32'd0;
    end
    register_value[ADDR_ID[7:2]] = ID_VALUE;
    register_value[ADDR_CTRL[7:2]] = {31'd0, enable_reg};
    register_value[ADDR_STATUS[7:2]] = {30'd0, idle, init_done};
    register_value[ADDR_ERROR[7:2]] = {29'd0, error_reg};
    register_value[ADDR_LOCAL_ID[7:2]] = {22'd0, local_id_reg};
    register_value[ADDR_INCARNATION[7:2]] = {16'd0, incarnation_reg};
    register_value[ADDR_UNSCHED_BYTES[7:2]] = {11'd0, unsched_bytes_reg};
    register_value[ADDR_GRANT_WINDOW[7:2]] = {11'd0, grant_window_reg};
    register_value[ADDR_GRANT_QUANTUM[7:2]] = {11'd0, grant_quantum_reg};
    register_value[ADDR_PRIO_SPLIT[7:2]] = {29'd0, prio_split_reg};
    register_value[ADDR_CUTOFF[7:2]+6'd0] = {11'd0, cutoff_reg[0]};
    register_value[ADDR_CUTOFF[7:2]+6'd1] = {11'd0, cutoff_reg[1]};
    register_value[ADDR_CUTOFF[7:2]+6'd2] = {11'd0, cutoff_reg[2]};
    register_value[ADDR_CUTOFF[7:2]+6'd3] = {11'd0, cutoff_reg[3]};
    register_value[ADDR_CUTOFF[7:2]+6'd4] = {11'd0, cutoff_reg[4]};
    register_value[ADDR_CUTOFF[7:2]+6'd5] = {11'd0, cutoff_reg[5]};
    register_value[ADDR_CUTOFF[7:2]+6'd6] = {11'd0, cutoff_reg[6]};
    register_value[ADDR_INBOUND_LIMIT[7:2]] = {21'd0, inbound_limit_reg};
    register_value[ADDR_DATA_GAP[7:2]] = {28'd0, data_gap_reg};
    register_value[ADDR_TICK_CYCLES[7:2]] = {16'd0, tick_cycles_reg};
    register_value[ADDR_RESEND_TIMEOUT[7:2]] = {{(32 - TIMER_W) {1'b0}}, resend_timeout_reg};
    register_value[ADDR_RESEND_ROUNDS[7:2]] = {24'd0, resend_rounds_reg};
    register_value[ADDR_PROBE_TIMEOUT[7:2]] = {{(32 - TIMER_W) {1'b0}}, probe_timeout_reg};
    register_value[ADDR_PROBE_LIMIT[7:2]] = {24'd0, probe_limit_reg};
    register_value[ADDR_BACKOFF[7:2]] = {{(32 - TIMER_W) {1'b0}}, backoff_reg};
    register_value[ADDR_BUSY_LIMIT[7:2]] = {24'd0, busy_limit_reg};
    register_value[ADDR_TOMBSTONE[7:2]] = {{(32 - TIMER_W) {1'b0}}, tombstone_reg};
    register_value[ADDR_HOLE_TIMEOUT[7:2]] = {{(32 - TIMER_W) {1'b0}}, hole_timeout_reg};
    register_value[ADDR_CMD_BASE_LO[7:2]] = {cmd_base_lo_reg, 5'd0};
    register_value[ADDR_CMD_BASE_HI[7:2]] = cmd_base_hi_reg;
    register_value[ADDR_CMD_SIZE[7:2]] = {27'd0, cmd_size_reg};
    register_value[ADDR_CMD_PROD[7:2]] = cmd_prod_reg;
    register_value[ADDR_CPL_BASE_LO[7:2]] = {cpl_base_lo_reg, 5'd0};
    register_value[ADDR_CPL_BASE_HI[7:2]] = cpl_base_hi_reg;
    register_value[ADDR_CPL_SIZE[7:2]] = {27'd0, cpl_size_reg};
    register_value[ADDR_CPL_CONS[7:2]] = cpl_cons_reg;
    register_value[ADDR_IRQ_ENABLE[7:2]] = {30'd0, irq_enable_reg};
    register_value[ADDR_IRQ_STATUS[7:2]] = {30'd0, irq_status_reg};
    register_value[ADDR_IRQ_THRESHOLD[7:2]] = {16'd0, irq_threshold_reg};
  end

  // which counter a read address names, if any
  reg                        read_is_counter;
  reg  [COUNTER_INDEX_W-1:0] read_counter;
  wire [                9:0] read_word = read_addr_reg;
  wire [                9:0] stat_offset = read_word - ADDR_STATS[11:2];
  wire [                9:0] malformed_offset = read_word - ADDR_MALFORMED[11:2];

  always @(*) begin
    read_is_counter = 1'b1;
    read_counter    = {COUNTER_INDEX_W{1'b0}};
    if (read_word == ADDR_CMD_CONS[11:2]) read_counter = COUNTER_CMD_CONS;
    else if (read_word == ADDR_CPL_PROD[11:2]) read_counter = COUNTER_CPL_PROD;
    else if (stat_offset < STAT_WORDS) read_counter = stat_offset[COUNTER_INDEX_W-1:0];
    else if (malformed_offset < MALFORMED_WORDS)
      read_counter = MALFORMED_FIRST + malformed_offset[COUNTER_INDEX_W-1:0];
    else read_is_counter = 1'b0;
  end

  reg [1:0] read_state_next;
  reg       ar_ready_reg;
  reg       r_valid_reg;

  assign s_axil_arready = ar_ready_reg && !rst;
  assign s_axil_rvalid  = r_valid_reg && !rst;
  assign s_axil_rdata   = read_data_reg;
  assign s_axil_rresp   = RESP_OKAY;

  always @(*) begin
    read_state_next = read_state_reg;
    case (read_state_reg)
      READ_IDLE: if (s_axil_arvalid && s_axil_arready) read_state_next = READ_LOW;
      READ_LOW:  read_state_next = READ_HIGH;
      READ_HIGH: read_state_next = READ_DONE;
      default:   if (s_axil_rready) read_state_next = READ_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      read_state_reg <= READ_IDLE;
      ar_ready_reg   <= 1'b0;
      r_valid_reg    <= 1'b0;
    end else begin
      read_state_reg <= read_state_next;
      ar_ready_reg   <= (read_state_next == READ_IDLE);
      r_valid_reg    <= (read_state_next == READ_DONE);
    end
  end

  wire ar_clk;

  bln_clock_gate u_ar_gate (
      .clk    (clk),
      .en     (s_axil_arvalid && s_axil_arready),
      .test_en(1'b0),
      .gclk   (ar_clk)
  );

  always @(posedge ar_clk) begin
    read_addr_reg <= s_axil_araddr;
  end

  always @(posedge clk) begin
    if (read_state_reg == READ_LOW)
      read_data_reg <= read_is_counter ? {16'd0, count_low[read_counter]} :
                       (read_word[9:6] == 4'd0) ? register_value[read_word[5:0]] : 32'd0;
    if (read_state_reg == READ_HIGH && read_is_counter)
      read_data_reg[31:16] <= count_high[read_counter];
  end

  // outputs
  genvar index;
  generate
    for (index = 0; index < 7; index = index + 1) begin : g_cutoff
      assign cfg_cutoff[index*`BLN_MSG_LEN_W+:`BLN_MSG_LEN_W] = cutoff_reg[index];
    end
  endgenerate

  assign cfg_enable         = enable_reg;
  assign cfg_local_id       = local_id_reg;
  assign cfg_incarnation    = incarnation_reg;
  assign cfg_unsched_bytes  = unsched_bytes_reg;
  assign cfg_grant_window   = grant_window_reg;
  assign cfg_grant_quantum  = grant_quantum_reg;
  assign cfg_prio_split     = prio_split_reg;
  assign cfg_inbound_limit  = inbound_limit_reg;
  assign cfg_data_gap       = data_gap_reg;
  assign cfg_tick_cycles    = tick_cycles_reg;
  assign cfg_resend_timeout = {1'b0, resend_timeout_reg};
  assign cfg_resend_rounds  = resend_rounds_reg;
  assign cfg_probe_timeout  = {1'b0, probe_timeout_reg};
  assign cfg_probe_limit    = probe_limit_reg;
  assign cfg_backoff        = {1'b0, backoff_reg};
  assign cfg_busy_limit     = busy_limit_reg;
  assign cfg_tombstone      = {1'b0, tombstone_reg};
  assign cfg_hole_timeout   = {1'b0, hole_timeout_reg};

  assign cmd_base           = {cmd_base_hi_reg, cmd_base_lo_reg, 5'd0};
  assign cmd_size           = ring_size(cmd_size_reg);
  assign cmd_prod           = cmd_prod_reg[16:0];
  assign cpl_base           = {cpl_base_hi_reg, cpl_base_lo_reg, 5'd0};
  assign cpl_size           = ring_size(cpl_size_reg);
  assign cpl_cons           = cpl_cons_reg[16:0];

endmodule
