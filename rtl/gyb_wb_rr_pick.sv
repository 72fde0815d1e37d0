// Round-robin pick of one request, starting at a rotating pointer.
module gyb_wb_rr_pick #(
    parameter int unsigned N     = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_req,
    input  logic [IDX_W-1:0] i_ptr,
    output logic             o_any,
    output logic [IDX_W-1:0] o_idx
);

  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_req;
  logic [N-1:0] pick_from;

  // REQUESTS AT OR ABOVE THE POINTER FIRST
  always_comb begin
    for (int k = 0; k < N; k++) begin
      upper_mask[k] = (IDX_W'(k) >= i_ptr);
    end
    upper_req = i_req & upper_mask;
    pick_from = (|upper_req) ? upper_req : i_req;
  end

  // LOWEST SET BIT
  always_comb begin
    o_idx = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (pick_from[k]) o_idx = IDX_W'(k);
    end
    o_any = |i_req;
  end

`ifndef SYNTHESIS
  always_comb begin
    a_pick_in_req : assert (!o_any || i_req[o_idx]);
  end
`endif

endmodule
