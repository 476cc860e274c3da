`include "bln_defs.vh"

module bln_tx_prep (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [            2:0] cfg_prio_split,
    input  wire [       7*21-1:0] cfg_cutoff,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [`BLN_SRES_W-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [`BLN_SRES_W-1:0] m_data,
    output wire [`BLN_ADDR_W-1:0] m_addr,
    output wire [`BLN_PRIO_W-1:0] m_prio,
    output wire                   busy
);

  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam RES_W = `BLN_SRES_W;
  localparam CUTOFFS = 7;
  localparam RES_ADDR_LSB = 135;

  // stage 1: cutoffs and the low address half
  reg                d1_valid_reg;
  reg  [  RES_W-1:0] d1_res_reg;
  reg  [       32:0] d1_addr_low_reg;
  reg  [CUTOFFS-1:0] d1_above_reg;

  // stage 2: priority and the high address half
  reg                d2_valid_reg;
  reg  [  RES_W-1:0] d2_res_reg;
  reg  [       63:0] d2_addr_reg;
  reg  [        2:0] d2_prio_reg;

  wire               d2_free = !d2_valid_reg || m_ready;
  wire               d1_free = !d1_valid_reg || d2_free;
  wire [  LEN_W-1:0] res_len = s_data[`BLN_SRES_MSG_LEN];
  wire [  LEN_W-1:0] res_offset = s_data[`BLN_SRES_OFFSET];

  // void results only close the scheduler's wait
  assign s_ready = d1_free;
  wire take = s_valid && d1_free && !s_data[`BLN_SRES_VOID];

  // the low address half and its carry as a parallel prefix network, because synthesis maps a
  // plain add to a ripple carry chain and this one follows the input port
  function [32:0] address_sum;
    input [31:0] augend;
    input [31:0] addend;
    reg [31:0] generate_bits;
    reg [31:0] propagate_bits;
    reg [31:0] generate_next;
    reg [31:0] propagate_next;
    integer span;
    integer bit_index;
    begin
      generate_bits  = augend & addend;
      propagate_bits = augend ^ addend;
      for (span = 1; span < 32; span = span * 2) begin
        generate_next  = generate_bits;
        propagate_next = propagate_bits;
        for (bit_index = span; bit_index < 32; bit_index = bit_index + 1) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
        generate_bits  = generate_next;
        propagate_bits = propagate_next;
      end
      address_sum = {generate_bits[31], (augend ^ addend) ^ {generate_bits[30:0], 1'b0}};
    end
  endfunction

  reg [CUTOFFS-1:0] above;
  integer index;

  always @(*) begin
    for (index = 0; index < CUTOFFS; index = index + 1) begin
      above[index] = res_len > cfg_cutoff[index*21+:21];
    end
  end

  always @(posedge clk) begin
    if (rst) d1_valid_reg <= 1'b0;
    else if (d1_free) d1_valid_reg <= take;
  end

  always @(posedge clk) begin
    if (take) begin
      d1_res_reg      <= s_data;
      d1_addr_low_reg <= address_sum(s_data[RES_ADDR_LSB+:32], {11'd0, res_offset});
      d1_above_reg    <= above;
    end
  end

  // unscheduled priority
  wire [2:0] unscheduled_prio;

  bln_unscheduled_prio u_unscheduled_prio (
      .above         (d1_above_reg),
      .cfg_prio_split(cfg_prio_split),
      .prio          (unscheduled_prio)
  );

  always @(posedge clk) begin
    if (rst) d2_valid_reg <= 1'b0;
    else if (d2_free) d2_valid_reg <= d1_valid_reg;
  end

  always @(posedge clk) begin
    if (d1_valid_reg && d2_free) begin
      d2_res_reg <= d1_res_reg;
      d2_addr_reg <= {
        d1_res_reg[RES_ADDR_LSB+32+:32] + {31'd0, d1_addr_low_reg[32]}, d1_addr_low_reg[31:0]
      };
      d2_prio_reg <= d1_res_reg[`BLN_SRES_SCHEDULED] ? d1_res_reg[`BLN_SRES_GRANT_PRIO] :
          unscheduled_prio;
    end
  end

  assign m_valid = d2_valid_reg;
  assign m_data  = d2_res_reg;
  assign m_addr  = d2_addr_reg;
  assign m_prio  = d2_prio_reg;
  assign busy    = d1_valid_reg || d2_valid_reg;

endmodule
