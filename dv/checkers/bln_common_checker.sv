module bln_fifo_checker #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  // occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  a_count_step :
  assert property (@(posedge clk) disable iff (rst)
      1'b1 |=> count == $past(count) + ($past(s_valid && s_ready) ? 1 : 0) - ($past(m_valid && m_ready) ? 1 : 0));
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0));
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (rst) s_ready == (count != DEPTH));

  // output held until taken
  a_output_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready |=> m_valid && $stable(m_data));

endmodule

module bln_skid_buffer_checker #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  a_output_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready |=> m_valid && $stable(m_data));

  // registered ready
  a_never_two_waiting :
  assert property (@(posedge clk) disable iff (rst) !s_ready |-> m_valid);

endmodule

module bln_stream_merge_checker #(
    parameter N     = 2,
    parameter WIDTH = 32
) (
    input logic               clk,
    input logic               rst,
    input logic [      N-1:0] s_valid,
    input logic [      N-1:0] s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data
);

  a_one_winner :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_valid & s_ready));
  a_ready_only_when_valid :
  assert property (@(posedge clk) disable iff (rst) (s_ready & ~s_valid) == '0);
  a_output_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready |=> m_valid && $stable(m_data));

endmodule

bind bln_fifo bln_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind bln_skid_buffer bln_skid_buffer_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind bln_stream_merge bln_stream_merge_checker #(
    .N    (N),
    .WIDTH(WIDTH)
) u_merge_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

module bln_ram_posted_checker #(
    parameter DEPTH   = 1024,
    parameter WIDTH   = 32,
    parameter ENTRIES = 6,
    parameter ADDR_W  = 10
) (
    input logic               clk,
    input logic               rst,
    input logic               clear,
    input logic [ADDR_W-1:0]  clear_addr,
    input logic               read,
    input logic [ADDR_W-1:0]  read_addr,
    input logic [ WIDTH-1:0]  rdata,
    input logic               write,
    input logic [ADDR_W-1:0]  write_addr,
    input logic [ WIDTH-1:0]  write_data,
    input logic [ENTRIES-1:0] held,
    input logic [ENTRIES-1:0] place,
    input logic [ENTRIES-1:0] drained,
    input logic [ENTRIES-1:0] read_match,
    input logic [ENTRIES-1:0] write_match,
    input logic               read_hit,
    input logic [        1:0] bank_read,
    input logic [        1:0] bank_held,
    input logic [        1:0] bank_drain
);

  // every write issued so far, for the rows written since reset
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] known_reg;
  logic             expect_reg;
  logic [WIDTH-1:0] expected_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      known_reg  <= '0;
      expect_reg <= 1'b0;
    end else begin
      expect_reg <= read && (known_reg[read_addr] || (write && write_addr == read_addr));
      expected_reg <= (write && write_addr == read_addr) ? write_data : shadow[read_addr];
      if (clear) begin
        known_reg[clear_addr] <= 1'b1;
        shadow[clear_addr] <= '0;
      end
      if (write) begin
        known_reg[write_addr] <= 1'b1;
        shadow[write_addr] <= write_data;
      end
    end
  end

  // a read returns every write issued up to its own cycle
  a_posted_read_latest :
  assert property (@(posedge clk) disable iff (rst) expect_reg |-> rdata == expected_reg);
  // a write always finds its entry or a free one
  a_posted_no_overflow :
  assert property (@(posedge clk) disable iff (rst) write |-> $onehot(place));
  // an address is held at most once
  a_posted_one_entry_read :
  assert property (@(posedge clk) disable iff (rst) read |-> $onehot0(read_match));
  a_posted_one_entry_write :
  assert property (@(posedge clk) disable iff (rst) write |-> $onehot0(write_match));
  a_posted_no_write_in_clear :
  assert property (@(posedge clk) disable iff (rst) clear |-> !read && !write && held == '0);
  // one port operation a cycle in each bank, and each bank writes a held entry in every cycle it is not read
  a_posted_one_op_a_bank :
  assert property (@(posedge clk) disable iff (rst) (bank_read & bank_drain) == 2'b00);
  a_posted_drain_when_free :
  assert property (@(posedge clk) disable iff (rst) !clear |-> bank_drain == (bank_held & ~bank_read));
  a_posted_read_one_bank :
  assert property (@(posedge clk) disable iff (rst) bank_read != 2'b11 && (bank_read == 2'b00 || read));

  c_posted_read_from_buffer :
  cover property (@(posedge clk) disable iff (rst) read && read_hit);
  c_posted_read_and_write :
  cover property (@(posedge clk) disable iff (rst) bank_read != 2'b00 && bank_drain != 2'b00);
  // a write replaces the entry whose old data goes to the ram in the same cycle, and stays held
  a_posted_replace_stays :
  assert property (@(posedge clk) disable iff (rst) (place & drained) != '0 |=> (held & $past(place & drained)) != '0);
  c_posted_replace_draining :
  cover property (@(posedge clk) disable iff (rst) (place & drained) != '0);
  c_posted_full :
  cover property (@(posedge clk) disable iff (rst) held == '1);

endmodule

bind bln_ram_posted bln_ram_posted_checker #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .ENTRIES(ENTRIES),
    .ADDR_W (ADDR_W)
) u_ram_posted_checker (
    .clk        (clk),
    .rst        (rst),
    .clear      (clear),
    .clear_addr (clear_addr),
    .read       (read),
    .read_addr  (read_addr),
    .rdata      (rdata),
    .write      (write),
    .write_addr (write_addr),
    .write_data (write_data),
    .held       (held_reg),
    .place      (place),
    .drained    (drained),
    .read_match (read_match),
    .write_match(write_match),
    .read_hit   (read_hit),
    .bank_read  (bank_read),
    .bank_held  (bank_held),
    .bank_drain (bank_drain)
);
