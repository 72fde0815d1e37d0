// Round-robin arbiter with an optional grant hold until the grant is taken.
module gyb_rr_arb #(
    parameter  int unsigned N     = 4,
    parameter  bit          HOLD  = 1'b0,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  logic [IDX_W-1:0] ptr_r;
  logic [IDX_W-1:0] ptr_nxt;
  logic hold_r;
  logic [IDX_W-1:0] hold_idx_r;
  logic found;
  logic [IDX_W-1:0] found_idx;

  // SEARCH FROM POINTER
  always_comb begin
    int unsigned idx;
    found     = 1'b0;
    found_idx = '0;
    for (int unsigned offset = 0; offset < N; offset++) begin
      idx = int'(ptr_r) + offset;
      if (idx >= N) begin
        idx = idx - N;
      end
      if (!found && i_req[idx]) begin
        found     = 1'b1;
        found_idx = IDX_W'(idx);
      end
    end
  end

  // GRANT
  always_comb begin
    if (HOLD && hold_r) begin
      o_valid     = 1'b1;
      o_grant_idx = hold_idx_r;
    end else begin
      o_valid     = found;
      o_grant_idx = found_idx;
    end
    o_grant = '0;
    o_grant[o_grant_idx] = o_valid;
  end

  // POINTER
  always_comb begin
    ptr_nxt = ptr_r;
    if (o_valid && i_take) begin
      ptr_nxt = (int'(o_grant_idx) == N - 1) ? '0 : o_grant_idx + IDX_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r      <= '0;
      hold_r     <= 1'b0;
      hold_idx_r <= '0;
    end else begin
      ptr_r      <= ptr_nxt;
      hold_r     <= HOLD && o_valid && !i_take;
      hold_idx_r <= o_grant_idx;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_req[o_grant_idx]);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);
`endif

endmodule
