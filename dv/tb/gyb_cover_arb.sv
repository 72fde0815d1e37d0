// Cover points of the requests and ops meeting at one bank arbiter.
module gyb_cover_arb
  import gyb_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [NUM_PORTS-1:0] i_req_valid,
    input port_req_t [NUM_PORTS-1:0] i_req,
    input logic                      o_op_valid,
    input bank_op_t                  o_op
);

  // Ops of one set within this many cycles of each other are in the pipeline together
  localparam int unsigned RACE_CYCLES = RSP_DELAY;
  // Ops that use the data array twice hold their set until they leave the pipeline, so a
  // correction op and a partial write of one set meet only back to back, the later one granted
  // in the cycle after the earlier one's hold ends
  localparam int unsigned HOLD_CYCLES = RSP_DELAY + 1;
  localparam int unsigned AGE_W = 4;

  // SAME LINE ACROSS PORTS
  logic same_line;
  logic same_line_rw;

  always_comb begin
    same_line    = 1'b0;
    same_line_rw = 1'b0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      for (int b = a + 1; b < NUM_PORTS; b++) begin
        if (i_req_valid[a] && i_req_valid[b] && (i_req[a].addr == i_req[b].addr)) begin
          same_line = 1'b1;
          same_line_rw |= i_req[a].is_write != i_req[b].is_write;
        end
      end
    end
  end

  // SCRUB AND CORRECTION AGAINST PARTIAL WRITES
  logic partial_write;
  logic scrub;
  logic correct;

  assign partial_write = o_op_valid && (o_op.op == OP_WRITE) && !o_op.full;
  assign scrub         = o_op_valid && (o_op.op == OP_SCRUB);
  assign correct       = o_op_valid && (o_op.op == OP_CORRECT);

  typedef struct packed {
    logic [AGE_W-1:0] age;
    set_t             set;
  } last_op_t;

  last_op_t last_write_r;
  last_op_t last_scrub_r;
  last_op_t last_correct_r;

  function automatic last_op_t track(last_op_t last, logic seen, set_t set);
    if (seen) return '{age: '0, set: set};
    if (last.age != '1) last.age = last.age + 1'b1;
    return last;
  endfunction

  function automatic logic near(last_op_t last, set_t set, int unsigned cycles = RACE_CYCLES);
    return (last.age < AGE_W'(cycles)) && (last.set == set);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_r   <= '{age: '1, set: '0};
      last_scrub_r   <= '{age: '1, set: '0};
      last_correct_r <= '{age: '1, set: '0};
    end else begin
      last_write_r   <= track(last_write_r, partial_write, o_op.set);
      last_scrub_r   <= track(last_scrub_r, scrub, o_op.set);
      last_correct_r <= track(last_correct_r, correct, o_op.set);
    end
  end

  // GRANT LOG
  always @(posedge i_clk) begin
    if (i_rst_n && o_op_valid && gyb_tb_pkg::arb_log_on)
      gyb_tb_pkg::arb_log.push_back('{
          cycle: gyb_tb_pkg::cycle,
          op: o_op.op,
          set: o_op.set,
          way: o_op.way,
          full: o_op.full,
          word: int'(o_op.word),
          addr: o_op.addr
      });
  end

  same_line_two_ports : cover property (@(posedge i_clk) disable iff (!i_rst_n) same_line);
  same_line_read_write_ports : cover property (@(posedge i_clk) disable iff (!i_rst_n) same_line_rw);

  scrub_races_partial_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (partial_write && near(last_scrub_r, o_op.set)) || (scrub && near(last_write_r, o_op.set)));

  correct_races_partial_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (partial_write && near(last_correct_r, o_op.set, HOLD_CYCLES)) ||
      (correct && near(last_write_r, o_op.set, HOLD_CYCLES)));

endmodule

bind gyb_bank_arb gyb_cover_arb u_cover_arb (.*);
