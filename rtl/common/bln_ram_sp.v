module bln_ram_sp #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef BLN_ASAP7_MACROS
  // arrays up to 4096 bits stay flops
  localparam BITS = DEPTH * WIDTH;
  localparam SMALL_LIMIT = 4096;
  // macro choice
  localparam MACRO_KIND = (BITS <= SMALL_LIMIT) ? 0 :
                          (DEPTH >= 2048) ? 1 :
                          (WIDTH > 64 && DEPTH <= 64) ? 2 :
                          (WIDTH > 64) ? 3 :
                          (WIDTH > 32) ? 4 : 5;
  localparam TILE_DEPTH = (MACRO_KIND == 1) ? 2048 :
                          (MACRO_KIND == 2) ? 64 :
                          (MACRO_KIND == 3) ? 256 :
                          (MACRO_KIND == 4) ? 128 : 256;
  localparam TILE_WIDTH = (MACRO_KIND == 1) ? 39 :
                          (MACRO_KIND == 2) ? 256 :
                          (MACRO_KIND == 3) ? 256 :
                          (MACRO_KIND == 4) ? 64 : 32;
`else
  localparam MACRO_KIND = 0;
  localparam TILE_DEPTH = DEPTH;
  localparam TILE_WIDTH = WIDTH;
`endif

  generate
    if (MACRO_KIND == 0) begin : g_array
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) memory[addr] <= wdata;
          else rdata_reg <= memory[addr];
        end
      end

      assign rdata = rdata_reg;

`ifndef SYNTHESIS
      // random start so that no unit depends on cleared contents
      localparam RANDOM_WORDS = (WIDTH + 31) / 32;
      // the bits past WIDTH are filled and never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg [32*RANDOM_WORDS-1:0] random_row;
      /* verilator lint_on UNUSEDSIGNAL */
      integer index;
      integer word;
      initial begin
        for (index = 0; index <= DEPTH; index = index + 1) begin
          for (word = 0; word < RANDOM_WORDS; word = word + 1) random_row[32*word+:32] = $random;
          if (index < DEPTH) memory[index] = random_row[WIDTH-1:0];
          else rdata_reg = random_row[WIDTH-1:0];
        end
      end
`endif
    end else begin : g_macro
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PADDED = COLUMNS * TILE_WIDTH;

      wire [PADDED-1:0] wdata_padded = {{(PADDED - WIDTH) {1'b0}}, wdata};
      wire [TILE_ADDR_W+ADDR_W-1:0] addr_wide = {{TILE_ADDR_W{1'b0}}, addr};
      wire [PADDED*ROWS-1:0] row_rdata;
      wire [ROW_W-1:0] row_select;
      reg [ROW_W-1:0] read_row_reg;

      if (ROWS > 1) begin : g_rows
        assign row_select = addr_wide[TILE_ADDR_W+ROW_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign row_select = 1'b0;
      end

      // read row held for the output mux
      always @(posedge clk) begin
        if (en && !we) read_row_reg <= row_select;
      end

      genvar row;
      genvar column;
      // a macro draws clock power on every edge, enabled or not, so each row has its own gate
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_enable = en && (row_select == row);
        wire row_clk;

        bln_clock_gate u_gate (
            .clk    (clk),
            .en     (row_enable),
            .test_en(1'b0),
            .gclk   (row_clk)
        );

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          bln_ram_macro #(
              .KIND(MACRO_KIND)
          ) u_macro (
              .clk  (row_clk),
              .ce   (row_enable),
              .we   (we),
              .addr (addr_wide[TILE_ADDR_W-1:0]),
              .wdata(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rdata(row_rdata[row*PADDED+column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      if (ROWS > 1) begin : g_row_mux
        assign rdata = row_rdata[read_row_reg*PADDED+:WIDTH];
      end else begin : g_one_row_out
        assign rdata = row_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
