// Tree priority encoder for the MSHR unit.
module gyb_mshr_prio #(
    parameter int unsigned WIDTH = 32,
    parameter bit HIGH_FIRST = 1'b0,
    localparam int unsigned IDX_W = $clog2(WIDTH)
) (
    input  logic [WIDTH-1:0] i_vec,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  localparam int unsigned LEAVES = 1 << IDX_W;

  // TREE LEVELS
  logic [IDX_W:0][LEAVES-1:0] level_valid;
  logic [IDX_W:0][LEAVES-1:0][IDX_W-1:0] level_idx;

  always_comb begin
    level_valid = '0;
    level_idx   = '0;
    for (int j = 0; j < int'(WIDTH); j++) begin
      level_valid[0][j] = i_vec[j];
    end
    for (int l = 1; l <= int'(IDX_W); l++) begin
      for (int j = 0; j < int'(LEAVES >> l); j++) begin
        logic take_right;
        take_right = HIGH_FIRST ? level_valid[l-1][2*j+1] : !level_valid[l-1][2*j];
        level_valid[l][j] = level_valid[l-1][2*j] | level_valid[l-1][2*j+1];
        level_idx[l][j] = take_right ? level_idx[l-1][2*j+1] : level_idx[l-1][2*j];
        level_idx[l][j][l-1] = take_right;
      end
    end
  end

  assign o_valid = level_valid[IDX_W][0];
  assign o_idx   = level_idx[IDX_W][0];

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (WIDTH >= 2)
    else $fatal(1, "gyb_mshr_prio needs WIDTH of at least 2");
  end

  always_comb begin
    if (o_valid) begin
      assert (i_vec[o_idx]);
    end
    for (int j = 0; j < int'(WIDTH); j++) begin
      if (o_valid && HIGH_FIRST && j > int'(o_idx)) assert (!i_vec[j]);
      if (o_valid && !HIGH_FIRST && j < int'(o_idx)) assert (!i_vec[j]);
    end
  end
`endif

endmodule
