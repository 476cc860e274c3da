module bln_host_counter #(
    parameter INC_W = 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [INC_W-1:0] inc,
    output wire [     15:0] low,
    output wire [     15:0] high
);

  reg  [15:0] low_reg;
  reg  [15:0] high_reg;
  reg         carry_reg;

  wire [16:0] low_sum = {1'b0, low_reg} + {{(17 - INC_W) {1'b0}}, inc};

  // a gate for each half
  wire        low_clk;
  wire        high_clk;

  bln_clock_gate u_low_gate (
      .clk    (clk),
      .en     (rst || (|inc) || carry_reg),
      .test_en(1'b0),
      .gclk   (low_clk)
  );

  bln_clock_gate u_high_gate (
      .clk    (clk),
      .en     (rst || carry_reg),
      .test_en(1'b0),
      .gclk   (high_clk)
  );

  // the upper half takes the carry one cycle late, so a read pairs low at cycle n with high at n + 1
  always @(posedge low_clk) begin
    if (rst) begin
      low_reg   <= 16'd0;
      carry_reg <= 1'b0;
    end else begin
      if (|inc) low_reg <= low_sum[15:0];
      if (|inc || carry_reg) carry_reg <= low_sum[16];
    end
  end

  always @(posedge high_clk) begin
    if (rst) high_reg <= 16'd0;
    else if (carry_reg) high_reg <= high_reg + 16'd1;
  end

  assign low  = low_reg;
  assign high = high_reg;

endmodule
