// Rotating pick of the lowest request above the last one taken, else the lowest request.
module gyb_mshr_rr #(
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned IDX_W = $clog2(WIDTH)
) (
    input  logic [WIDTH-1:0] i_vec,
    input  logic [IDX_W-1:0] i_last,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  logic [WIDTH-1:0] vec_above;
  logic             any_valid;
  logic [IDX_W-1:0] any_idx;
  logic             above_valid;
  logic [IDX_W-1:0] above_idx;

  always_comb begin
    for (int i = 0; i < int'(WIDTH); i++) begin
      vec_above[i] = i_vec[i] && IDX_W'(i) > i_last;
    end
  end

  gyb_mshr_prio #(
      .WIDTH     (WIDTH),
      .HIGH_FIRST(1'b0)
  ) u_any (
      .i_vec  (i_vec),
      .o_valid(any_valid),
      .o_idx  (any_idx)
  );

  gyb_mshr_prio #(
      .WIDTH     (WIDTH),
      .HIGH_FIRST(1'b0)
  ) u_above (
      .i_vec  (vec_above),
      .o_valid(above_valid),
      .o_idx  (above_idx)
  );

  assign o_valid = any_valid;
  assign o_idx   = above_valid ? above_idx : any_idx;

`ifndef SYNTHESIS
  // ASSERTIONS
  // No clock here, so the checks are immediate
  always_comb begin
    if (o_valid) begin
      assert (i_vec[o_idx]);
    end
    for (int i = 0; i < int'(WIDTH); i++) begin
      if (above_valid && i_vec[i] && IDX_W'(i) > i_last) assert (IDX_W'(i) >= o_idx);
      if (!above_valid && i_vec[i]) assert (IDX_W'(i) >= o_idx);
    end
  end
`endif

endmodule
