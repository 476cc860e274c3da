module bln_bypass_buffer #(
    parameter WIDTH = 32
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

  // A transfer that the consumer does not take in its own cycle waits in the buffer. The ready
  // toward the producer is a register, and the data reaches the consumer without delay.
  reg             held_valid_reg;
  reg [WIDTH-1:0] held_data_reg;

  assign s_ready = !held_valid_reg;
  assign m_valid = held_valid_reg || s_valid;
  assign m_data  = held_valid_reg ? held_data_reg : s_data;

  always @(posedge clk) begin
    if (rst) held_valid_reg <= 1'b0;
    else if (held_valid_reg) held_valid_reg <= !m_ready;
    else held_valid_reg <= s_valid && !m_ready;
  end

  always @(posedge clk) begin
    if (!held_valid_reg && s_valid && !m_ready) held_data_reg <= s_data;
  end

endmodule
