module bln_skid_buffer #(
    parameter WIDTH      = 32,
    parameter RESET_DATA = 0
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             push = s_valid && !skid_valid_reg;
  wire             out_free = !out_valid_reg || m_ready;

  assign s_ready = !skid_valid_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

  // control
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (out_free) out_valid_reg <= skid_valid_reg || push;
      if (skid_valid_reg && out_free) skid_valid_reg <= 1'b0;
      else if (push && !out_free) skid_valid_reg <= 1'b1;
    end
  end

  // data registers behind their own gates, so that they see no edge while idle
  // with RESET_DATA the output data is cleared by reset too, for data bits that a port reads as control
  wire out_load = (out_free && (skid_valid_reg || push)) || ((RESET_DATA != 0) && rst);
  wire skid_load = push && !out_free;
  wire out_clk;
  wire skid_clk;

  bln_clock_gate u_out_gate (
      .clk    (clk),
      .en     (out_load),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  bln_clock_gate u_skid_gate (
      .clk    (clk),
      .en     (skid_load),
      .test_en(1'b0),
      .gclk   (skid_clk)
  );

  always @(posedge out_clk) begin
    if ((RESET_DATA != 0) && rst) out_data_reg <= {WIDTH{1'b0}};
    else out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
  end

  always @(posedge skid_clk) begin
    skid_data_reg <= s_data;
  end

endmodule
