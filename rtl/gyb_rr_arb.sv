// Round-robin arbiter in which a requester withheld for a cycle keeps its turn.
module gyb_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic [    N-1:0] i_keep,      // withheld this cycle, would have been eligible
    input  logic [    N-1:0] i_lapse,     // offering but not eligible: a debt lapses
    input  logic             i_take,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  typedef logic [N-1:0] vec_t;

  // The pointer is kept as the mask of requesters at or above it, so the search is two
  // lowest-bit picks. An empty mask stands for the pointer at 0.
  vec_t ptr_mask_r;
  vec_t owed_r;  // passed over while withheld, served ahead of the pointer order

  function automatic vec_t lowest(vec_t v);
    return v & (~v + vec_t'(1));
  endfunction

  // SEARCH FROM POINTER
  vec_t upper;
  vec_t pick;
  vec_t owed_req;
  logic owed_any;

  assign upper    = i_req & ptr_mask_r;
  assign pick     = (upper != '0) ? lowest(upper) : lowest(i_req);
  assign owed_req = i_req & owed_r;
  assign owed_any = (owed_req != '0);

  // GRANT
  assign o_valid  = (i_req != '0);
  assign o_grant  = owed_any ? lowest(owed_req) : pick;

  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_W'(i);
      end
    end
  end

  // POINTER AND DEBTS
  // A normal grant moves the pointer past every withheld requester ahead of it, and each of
  // them is owed the turn it lost. An owed grant leaves the pointer where it is. A debt lapses
  // when its requester shows a request that cannot be granted, so that at most one debt is
  // open at a time and no requester is passed by more than one owed grant.
  logic normal;
  vec_t below;  // requesters under the normal pick
  vec_t ahead;  // requesters searched before the normal pick
  vec_t ptr_mask_nxt;
  vec_t owed_nxt;

  assign normal = !owed_any || (lowest(owed_req) == pick);
  assign below  = pick - vec_t'(1) & ~pick;
  assign ahead  = ((pick & ptr_mask_r) != '0) ? (ptr_mask_r & below) : (ptr_mask_r | below);

  always_comb begin
    ptr_mask_nxt = ptr_mask_r;
    owed_nxt     = owed_r & ~i_lapse;
    if (o_valid && i_take) begin
      if (normal) begin
        ptr_mask_nxt = ~(below | pick);
        owed_nxt     = owed_nxt | (i_keep & ahead);
      end
      owed_nxt = owed_nxt & ~o_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_mask_r <= '0;
      owed_r     <= '0;
    end else begin
      ptr_mask_r <= ptr_mask_nxt;
      owed_r     <= owed_nxt;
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
  a_keep_not_requesting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_keep & i_req) == '0);
`endif

endmodule
