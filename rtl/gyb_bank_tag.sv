// Tag arrays and PLRU bits of one bank with SECDED decode, write encode and init after reset.
module gyb_bank_tag
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    output logic          o_init_done,
    input  logic          i_re,
    input  set_t          i_rset,
    output tag_set_t      o_entry,
    output way_mask_t     o_single,
    output way_mask_t     o_double,
    output way_mask_t     o_pending_shadow,
    output way_mask_t     o_dirty_shadow,
    output syndrome_set_t o_syndrome,
    input  way_t          i_raw_rway,
    output tag_entry_t    o_raw,
    input  logic          i_we,
    input  set_t          i_wset,
    input  way_mask_t     i_wmask,
    input  way_mask_t     i_wmay,            // superset of i_wmask from registers
    input  way_t          i_wway,
    input  logic          i_went_on,
    input  tag_data_t     i_went,
    input  logic          i_raw_we,
    input  way_t          i_raw_wway,
    input  tag_entry_t    i_raw_wentry,
    output plru_t         o_plru,
    input  logic          i_plru_we,
    input  way_t          i_plru_wway
);

  // TAG INIT
  logic init_busy_r;
  set_t init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_set_r  <= '0;
    end else if (init_busy_r) begin
      init_set_r <= init_set_r + set_t'(1);
      if (init_set_r == set_t'(NUM_SETS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // WRITE PORT
  // One op writes one entry and empties the other ways it names. An injection writes one raw
  // entry, bypassing the encoder.
  logic                       ram_we;
  set_t                       ram_wset;
  way_mask_t                  ram_wmask;
  way_mask_t                  ram_raw;
  way_mask_t                  ram_ent;
  tag_data_t                  ent;
  logic       [TAG_CHK_W-1:0] ent_check;
  logic       [TAG_CHK_W-1:0] empty_check;
  tag_entry_t                 ent_cw;
  tag_entry_t                 empty_cw;

  always_comb begin
    if (init_busy_r) begin
      ram_we    = 1'b1;
      ram_wset  = init_set_r;
      ram_wmask = '1;
      ram_raw   = '0;
      ram_ent   = '0;
      ent       = '0;
    end else begin
      ram_we    = i_we || i_raw_we;
      ram_wset  = i_wset;
      ram_raw   = i_raw_we ? way_bit(i_raw_wway) : '0;
      ram_wmask = (i_we ? i_wmask : '0) | ram_raw;
      ram_ent   = i_went_on ? way_bit(i_wway) : '0;
      ent       = i_went;
    end
  end

  gyb_secded_enc #(
      .DATA_W(TAG_DATA_W)
  ) u_enc (
      .i_data (ent),
      .o_check(ent_check)
  );

  gyb_secded_enc #(
      .DATA_W(TAG_DATA_W)
  ) u_empty_enc (
      .i_data ('0),
      .o_check(empty_check)
  );

  always_comb begin
    ent_cw.pending_shadow = ent.pending;
    ent_cw.dirty_shadow   = ent.dirty;
    ent_cw.check          = ent_check;
    ent_cw.data           = ent;
    empty_cw              = '0;
    empty_cw.check        = empty_check;
  end

  // PLRU TOUCH
  // A touch writes only the nodes on the way's path, each pointing away from the way.
  plru_t plru_wmask;
  plru_t plru_wbits;
  logic  plru_we;

  always_comb begin
    plru_wmask = '0;
    plru_wbits = '0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      plru_wmask[((1<<level)-1)+(int'(i_plru_wway)>>(WAY_W-level))] = 1'b1;
      plru_wbits[((1<<level)-1)+(int'(i_plru_wway)>>(WAY_W-level))] = !i_plru_wway[WAY_W-1-level];
    end
    plru_we = i_plru_we;
    if (init_busy_r) begin
      plru_wmask = '1;
      plru_wbits = '0;
      plru_we    = 1'b1;
    end
  end

  // ARRAYS
  // The PLRU bits of a set ride in spare columns of way 0's tag RAM. An op writes its tag
  // entries and its touch in the same set in B4. The tag columns of that RAM are masked by
  // the ways the op may write, so the late write enable reaches only the enable pin.
  localparam int unsigned WAY0_W = TAG_ENTRY_W + PLRU_W;

  logic tag_may0;

  assign tag_may0 = init_busy_r || i_wmay[0];

  tag_entry_t    [NUM_WAYS-1:0] wentry;
  tag_entry_t    [NUM_WAYS-1:0] rentry;
  tag_set_t                     dec_data;
  way_mask_t                    dec_single;
  way_mask_t                    dec_double;
  syndrome_set_t                dec_syndrome;
  plru_t                        plru_rbits;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic tag_we;

    assign tag_we = ram_we && ram_wmask[w];

    always_comb begin
      wentry[w] = ram_ent[w] ? ent_cw : empty_cw;
      if (ram_raw[w]) begin
        wentry[w] = i_raw_wentry;
      end
    end

    if (w == 0) begin : g_plru
      logic [WAY0_W-1:0] rdata;

      gyb_ram_1r1w #(
          .DEPTH(NUM_SETS),
          .WIDTH(WAY0_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (tag_we || plru_we),
          .i_waddr(ram_wset),
          .i_wdata({plru_wbits, wentry[w]}),
          .i_wmask({plru_we ? plru_wmask : '0, {TAG_ENTRY_W{tag_may0}}}),
          .i_re   (i_re),
          .i_raddr(i_rset),
          .o_rdata(rdata)
      );

      assign rentry[w]  = rdata[TAG_ENTRY_W-1:0];
      assign plru_rbits = rdata[TAG_ENTRY_W+:PLRU_W];
    end else begin : g_tag
      gyb_ram_1r1w #(
          .DEPTH(NUM_SETS),
          .WIDTH(TAG_ENTRY_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (tag_we),
          .i_waddr(ram_wset),
          .i_wdata(wentry[w]),
          .i_wmask('1),
          .i_re   (i_re),
          .i_raddr(i_rset),
          .o_rdata(rentry[w])
      );
    end

    // B1 DECODE
    gyb_secded_dec #(
        .DATA_W(TAG_DATA_W)
    ) u_dec (
        .i_data    (rentry[w].data),
        .i_check   (rentry[w].check),
        .o_data    (dec_data[w]),
        .o_syndrome(dec_syndrome[w]),
        .o_single  (dec_single[w]),
        .o_double  (dec_double[w])
    );
  end

  // B2 REGISTERS
  always_ff @(posedge i_clk) begin
    o_entry <= dec_data;
    o_single <= dec_single;
    o_double <= dec_double;
    o_syndrome <= dec_syndrome;
    o_raw <= rentry[i_raw_rway];
    o_plru <= plru_rbits;
    for (int w = 0; w < NUM_WAYS; w++) begin
      o_pending_shadow[w] <= rentry[w].pending_shadow;
      o_dirty_shadow[w]   <= rentry[w].dirty_shadow;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !i_re && !i_we);
  a_raw_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_raw_we |-> !i_we);
  a_tag_write_foreseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (i_wmask & ~i_wmay) == '0);
  a_plru_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plru_we && !(i_we && i_wmask[0]) && !(i_raw_we && (i_raw_wway == '0)) |-> !i_wmay[0]);
  a_plru_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plru_we |-> !$isunknown(i_plru_wway));
  a_init_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);
`endif

endmodule
