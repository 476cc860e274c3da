module bln_fakeram_model #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // read data holds through writes, idle cycles and a stopped clock
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end

  // random start, as in the behavioural RAM
  localparam WORDS = (WIDTH + 31) / 32;
  reg [32*WORDS-1:0] random_row;
  integer index;
  integer word;
  initial begin
    for (index = 0; index <= DEPTH; index = index + 1) begin
      for (word = 0; word < WORDS; word = word + 1) random_row[32*word+:32] = $random;
      if (index < DEPTH) memory[index] = random_row[WIDTH-1:0];
      else rd_out = random_row[WIDTH-1:0];
    end
  end

endmodule
