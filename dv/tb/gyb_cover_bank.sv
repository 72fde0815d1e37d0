// Cover points of the error events of one bank.
module gyb_cover_bank
  import gyb_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       o_alloc_valid,
    input alloc_req_t o_alloc,
    input err_evt_t   o_err
);

  // A victim's data error is reported within a few cycles of its allocation, in either order
  localparam int unsigned VICTIM_WINDOW = 8;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } seen_t;

  seen_t [VICTIM_WINDOW-1:0] victims_r;
  seen_t [VICTIM_WINDOW-1:0] ce_r;
  seen_t [VICTIM_WINDOW-1:0] poison_r;
  logic                      dirty_victim;
  logic                      ce;
  logic                      wb_poison;
  logic                      victim_ce;
  logic                      victim_poison;

  always_comb begin
    dirty_victim  = o_alloc_valid && o_alloc.need_wb;
    ce            = o_err.valid && (o_err.kind == ERR_DATA_CE);
    wb_poison     = o_err.valid && (o_err.kind == ERR_WB_POISON);
    victim_ce     = 1'b0;
    victim_poison = 1'b0;
    for (int i = 0; i < VICTIM_WINDOW; i++) begin
      victim_ce |= ce && victims_r[i].valid && (victims_r[i].addr == o_err.addr);
      victim_ce |= dirty_victim && ce_r[i].valid && (ce_r[i].addr == o_alloc.victim_addr);
      victim_poison |= wb_poison && victims_r[i].valid && (victims_r[i].addr == o_err.addr);
      victim_poison |= dirty_victim && poison_r[i].valid && (poison_r[i].addr == o_alloc.victim_addr);
    end
    victim_ce |= ce && dirty_victim && (o_alloc.victim_addr == o_err.addr);
    victim_poison |= wb_poison && dirty_victim && (o_alloc.victim_addr == o_err.addr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victims_r <= '0;
      ce_r      <= '0;
      poison_r  <= '0;
    end else begin
      victims_r <= {victims_r[VICTIM_WINDOW-2:0], seen_t'{dirty_victim, o_alloc.victim_addr}};
      ce_r      <= {ce_r[VICTIM_WINDOW-2:0], seen_t'{ce, o_err.addr}};
      poison_r  <= {poison_r[VICTIM_WINDOW-2:0], seen_t'{wb_poison, o_err.addr}};
    end
  end

  // TAG ERRORS
  tag_single_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && (o_err.kind == ERR_TAG_CE));
  tag_single_bit_from_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err.valid && (o_err.kind == ERR_TAG_CE) && !o_err.from_fix);
  tag_double_bit_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && (o_err.kind == ERR_TAG_UE));
  tag_double_bit_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && (o_err.kind == ERR_TAG_LOST));

  // DATA ERRORS
  data_single_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ce && o_err.fix_req);
  data_double_bit_clean_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && (o_err.kind == ERR_DATA_INVAL));
  data_double_bit_dirty_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && (o_err.kind == ERR_DATA_POISON));
  data_single_bit_dirty_victim : cover property (@(posedge i_clk) disable iff (!i_rst_n) victim_ce);
  data_poison_dirty_victim : cover property (@(posedge i_clk) disable iff (!i_rst_n) victim_poison);

endmodule

bind gyb_bank gyb_cover_bank u_cover_bank (.*);
