// Types and replacement helpers shared by the bank pipeline modules.
package gyb_bank_pkg;

  import gyb_pkg::*;

  localparam int unsigned ROW_W = SET_W + WAY_W;  // data array row {set, way}
  localparam int unsigned FWD_STAGES = 4;  // tag writers B3 to B6
  localparam int unsigned PLRU_FWD_STAGES = 4;  // PLRU writers B3 to B6
  localparam int unsigned LOCAL_LOST = 4;  // lost sets kept until the error unit's record
  localparam int unsigned LOCAL_LIFE = 8;  // cycles a local lost set stays

  typedef tag_data_t [NUM_WAYS-1:0] tag_set_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WORDS_PER_LINE-1:0] word_mask_t;
  typedef logic [NUM_WAYS-1:0][TAG_CHK_W-1:0] syndrome_set_t;
  typedef logic [WORDS_PER_LINE-1:0][WORD_CHK_W-1:0] word_syndrome_t;
  typedef logic [WORDS_PER_LINE-1:0][WORD_CW_W-1:0] raw_row_t;
  typedef logic [TAG_CW_W-WORD_CW_W-1:0] flip_hi_t;  // tag injection bits above a data word

  // What an op does after its lookup
  typedef enum logic [2:0] {
    ACT_NONE  = 3'd0,  // no result
    ACT_HIT   = 3'd1,  // served in the pipeline
    ACT_ALLOC = 3'd2,  // outcome from the allocation answer
    ACT_RETRY = 3'd3,  // refused in the bank
    ACT_LOST  = 3'd4,  // set holds a lost dirty line
    ACT_FILL  = 3'd5,
    ACT_WBACK = 3'd6   // maintenance writeback, outcome from the allocation answer
  } act_e;

  // Tag error found in B2, reported in B4
  typedef struct packed {
    logic valid;
    err_kind_e kind;
    way_t way;
    logic [TAG_CHK_W-1:0] syndrome;
    line_addr_t addr;
    part_t part;
    logic part_unknown;  // unreadable entry outside the lookup's domain
    logic from_fix;  // the tag fix op's own way
    logic kept;  // the way is not rewritten, so the next lookup reports it again
  } tag_err_t;

  // Lookup decision of B2
  typedef struct packed {
    act_e act;
    alloc_kind_e kind;
    way_t way;  // hit, victim or fill way
    logic is_write;
    logic hit_poison;
    logic vic_valid;
    logic vic_dirty;  // victim goes to staging
    logic vic_poison;
    tag_t vic_tag;
    part_t vic_owner;
    logic stage_rsv;
    logic touch;
    logic touch_cond;  // touch only on the expected answer
    logic claim;  // way takes claim_entry on a grant
    tag_data_t claim_entry;
    logic rd_b3;
    logic wr_b3;
    logic merge_b5;  // fill of a write primary
    logic tag_retry;  // tag single-bit or several double-bit ways: turned back
    logic tag_kill;  // the op writes an unreadable entry invalid and reports it
    tag_err_t tag_err;
    logic tag_fix_req;  // a way with a tag single-bit error is left for OP_TAGFIX
    way_t tag_fix_way;
    logic chk_line;  // scrub or recheck: the way holds the line to check
    logic line_dirty;
    logic line_poison;
    tag_t line_tag;
    part_t line_owner;
  } ctl_t;

  // Tag writes of one op after B2: every way in mask is written, way takes ent and the
  // others are emptied. With cond set, way is written only on a granted allocation.
  typedef struct packed {
    way_mask_t mask;
    way_t way;
    logic cond;
    tag_data_t ent;
  } tag_wr_t;

  // Decision fields read in B4, and in B3 before it. The victim, the written-back line and the
  // checked line share the line fields, as an op reads at most one of them.
  typedef struct packed {
    act_e act;
    alloc_kind_e kind;
    way_t way;
    logic is_write;
    logic hit_poison;
    logic vic_valid;
    logic vic_dirty;
    logic stage_rsv;
    logic touch;
    logic touch_cond;
    logic claim;
    logic rd_b3;
    logic merge_b5;
    tag_err_t tag_err;
    logic tag_fix_req;
    way_t tag_fix_way;
    logic chk_line;
    logic line_dirty;
    logic line_poison;
    tag_t line_tag;
    part_t line_owner;
    tag_wr_t twr;
  } ctl_late_t;

  // Op fields read in B4, and in B3 before it. A data injection flips only the word's bits.
  typedef struct packed {
    op_e op;
    line_addr_t addr;
    part_t part;
    set_t set;
    port_t port;
    req_tag_t rtag;
    logic replay;
    logic full;
    strb_t strb;
    line_t data;
    mshr_ref_t mref;
    logic poison;
    axi_resp_e resp;
    logic prim_valid;
    logic [WORD_IDX_W-1:0] word;
    logic target_tag;
    logic [WORD_CW_W-1:0] flip;
  } op_late_t;

  // Tag writes of one op, for forwarding
  typedef struct packed {
    logic valid;
    set_t set;
    way_mask_t mask;
    way_t way;
    logic ent_on;  // way takes ent, otherwise it is emptied like the others
    tag_data_t ent;
  } tag_fwd_t;

  // PLRU touch of one op, for forwarding
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } plru_fwd_t;

  // Entry of way w after the writes of a forwarding record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tag_data_t fwd_entry(tag_fwd_t fwd, way_t w);
    return (fwd.ent_on && (fwd.way == w)) ? fwd.ent : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PLRU TREE
  // Node n has children 2n+1 (lower ways) and 2n+2. A bit of 0 points the victim search left.
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t next;
    logic [WAY_W-1:0] node;
    next = bits;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      node = WAY_W'(((1 << level) - 1) + (int'(way) >> (WAY_W - level)));
      next[node] = !way[WAY_W-1-level];
    end
    return next;
  endfunction

  // Masked walk: a node whose subtrees do not both hold mask ways goes to the one that does.
  function automatic way_t plru_pick(plru_t bits, way_mask_t mask);
    int unsigned prefix;
    logic [WAY_W-1:0] node;
    int unsigned half;
    int unsigned low;
    logic left_any;
    logic right_any;
    logic right;
    way_mask_t shifted;
    prefix = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      half      = NUM_WAYS >> (level + 1);
      low       = prefix * 2 * half;
      node      = WAY_W'(((1 << level) - 1) + prefix);
      shifted   = mask >> low;
      left_any  = |(shifted & way_mask_t'((1 << half) - 1));
      right_any = |((shifted >> half) & way_mask_t'((1 << half) - 1));
      right     = (left_any && right_any) ? bits[node] : right_any;
      prefix    = prefix * 2 + int'(right);
    end
    return way_t'(prefix);
  endfunction

  function automatic way_t lowest_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic logic [WORD_IDX_W-1:0] lowest_word(word_mask_t mask);
    logic [WORD_IDX_W-1:0] word;
    word = '0;
    for (int i = WORDS_PER_LINE - 1; i >= 0; i--) begin
      if (mask[i]) begin
        word = WORD_IDX_W'(i);
      end
    end
    return word;
  endfunction

  // More than one bit set
  function automatic logic several(way_mask_t mask);
    return (mask & (mask - way_mask_t'(1))) != '0;
  endfunction

  function automatic way_t way_index(way_mask_t onehot);
    way_t way;
    way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (onehot[w]) begin
        way = way | way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic way_mask_t way_bit(way_t way);
    return way_mask_t'(1) << way;
  endfunction

  // Bytes of each 32-bit word covered by strobes
  function automatic word_mask_t words_any(strb_t strb);
    word_mask_t any;
    for (int i = 0; i < WORDS_PER_LINE; i++) begin
      any[i] = |strb[i*4+:4];
    end
    return any;
  endfunction

  // Byte select: strobed bytes from a, others from b
  function automatic line_t byte_merge(line_t a, line_t b, strb_t strb);
    line_t out;
    for (int j = 0; j < STRB_W; j++) begin
      out[j*8+:8] = strb[j] ? a[j*8+:8] : b[j*8+:8];
    end
    return out;
  endfunction

endpackage
