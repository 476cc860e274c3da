module bln_ram_posted #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32,
    parameter ENTRIES = 6,
    // address bit that picks one of two banks, each a ram of half the depth
    parameter BANK_BIT = 0,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(ENTRIES + 1)
) (
    input  wire               clk,
    input  wire               rst,
    // clear writes zeros straight to the ram, only while nothing else runs
    input  wire               clear,
    input  wire [ ADDR_W-1:0] clear_addr,
    input  wire               read,
    input  wire [ ADDR_W-1:0] read_addr,
    // valid only in the cycle after the read
    output wire [  WIDTH-1:0] rdata,
    input  wire               write,
    input  wire [ ADDR_W-1:0] write_addr,
    input  wire [  WIDTH-1:0] write_data,
    // held entries in the next cycle
    output reg  [COUNT_W-1:0] held_next
);

  integer entry;

  reg [ENTRIES-1:0] held_reg;
  reg [ADDR_W-1:0] addr_reg[0:ENTRIES-1];
  reg [WIDTH-1:0] data_reg[0:ENTRIES-1];

  // a read takes the write entering in its own cycle, else the buffered write of its address
  reg [ENTRIES-1:0] read_match;
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      read_match[entry] = held_reg[entry] && (addr_reg[entry] == read_addr);
    end
  end

  wire incoming_match = write && (write_addr == read_addr);
  wire read_hit = incoming_match || (|read_match);

  // each bank drains its lowest held entry in every cycle that the read leaves it free
  wire read_bank = read_addr[BANK_BIT];
  wire [1:0] bank_read = {read && read_bank, read && !read_bank};
  reg [2*ENTRIES-1:0] drain_select;
  reg [2*ADDR_W-1:0] drain_addr;
  reg [2*WIDTH-1:0] drain_data;
  reg [1:0] bank_held;
  integer bank_index;
  always @(*) begin
    drain_select = {(2 * ENTRIES) {1'b0}};
    drain_addr   = {(2 * ADDR_W) {1'b0}};
    drain_data   = {(2 * WIDTH) {1'b0}};
    bank_held    = 2'b00;
    for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin
      for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
        if (held_reg[entry] && addr_reg[entry][BANK_BIT] == bank_index[0]) begin
          bank_held[bank_index] = 1'b1;
          drain_select[bank_index*ENTRIES+:ENTRIES] = {{(ENTRIES - 1) {1'b0}}, 1'b1} << entry;
          drain_addr[bank_index*ADDR_W+:ADDR_W] = addr_reg[entry];
          drain_data[bank_index*WIDTH+:WIDTH] = data_reg[entry];
        end
      end
    end
  end

  wire [1:0] bank_drain = clear ? 2'b00 : bank_held & ~bank_read;
  wire [ENTRIES-1:0] drained = ({ENTRIES{bank_drain[0]}} & drain_select[0+:ENTRIES]) |
                               ({ENTRIES{bank_drain[1]}} & drain_select[ENTRIES+:ENTRIES]);

  // a write to a held address replaces that entry, so an address is held at most once
  reg [ENTRIES-1:0] write_match;
  reg [ENTRIES-1:0] free_select;
  always @(*) begin
    free_select = {ENTRIES{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      write_match[entry] = held_reg[entry] && (addr_reg[entry] == write_addr);
    end
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!held_reg[entry]) free_select = {{(ENTRIES - 1) {1'b0}}, 1'b1} << entry;
    end
  end

  wire [ENTRIES-1:0] place = !write ? {ENTRIES{1'b0}} : (|write_match) ? write_match : free_select;
  wire [ENTRIES-1:0] held_after = (held_reg & ~drained) | place;

  always @(posedge clk) begin
    if (rst) held_reg <= {ENTRIES{1'b0}};
    else held_reg <= held_after;
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (place[entry]) begin
        addr_reg[entry] <= write_addr;
        data_reg[entry] <= write_data;
      end
    end
  end

  always @(*) begin
    held_next = {COUNT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      held_next = held_next + {{(COUNT_W - 1) {1'b0}}, held_after[entry]};
    end
  end

  // banks
  localparam HALF_W = ADDR_W - 1;

  function [HALF_W-1:0] half_of;
    input [ADDR_W-1:0] address;
    integer position;
    begin
      half_of = {HALF_W{1'b0}};
      for (position = 0; position < HALF_W; position = position + 1) begin
        half_of[position] = (position < BANK_BIT) ? address[position] : address[position+1];
      end
    end
  endfunction

  wire [ HALF_W-1:0] read_half = half_of(read_addr);
  wire [ HALF_W-1:0] clear_half = half_of(clear_addr);
  wire [2*WIDTH-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_clear = clear && (clear_addr[BANK_BIT] == bank);
      wire [HALF_W-1:0] drain_half = half_of(drain_addr[bank*ADDR_W+:ADDR_W]);

      bln_ram_sp #(
          .DEPTH(DEPTH / 2),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_clear || bank_read[bank] || bank_drain[bank]),
          .we   (bank_clear || !bank_read[bank]),
          .addr (bank_clear ? clear_half : bank_read[bank] ? read_half : drain_half),
          .wdata(bank_clear ? {WIDTH{1'b0}} : drain_data[bank*WIDTH+:WIDTH]),
          .rdata(bank_rdata[bank*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // read result a cycle later, selected by one-hot flops so that one gate level follows the ram. a hit
  // selects the entry holding its address, which only a write of that address replaces.
  reg [1:0] source_reg;
  reg [ENTRIES-1:0] hit_select_reg;
  always @(posedge clk) begin
    if (read) begin
      source_reg     <= {!read_hit && read_bank, !read_hit && !read_bank};
      hit_select_reg <= incoming_match ? place : read_match;
    end
  end

  reg [WIDTH-1:0] hit_data;
  always @(*) begin
    hit_data = {WIDTH{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      hit_data = hit_data | ({WIDTH{hit_select_reg[entry]}} & data_reg[entry]);
    end
  end

  assign rdata = hit_data | ({WIDTH{source_reg[1]}} & bank_rdata[WIDTH+:WIDTH]) |
                 ({WIDTH{source_reg[0]}} & bank_rdata[0+:WIDTH]);

endmodule
