// One downstream burst held by the LPDDR5 controller model.
class gyb_dram_req;
  bit                         is_write;
  bit          [  M_ID_W-1:0] id;
  bit          [  ADDR_W-1:0] addr;
  bit          [         7:0] len;
  bit          [  USER_W-1:0] user;
  int unsigned                ready_at;
  int unsigned                beat;
  bit          [         1:0] resp;
  bit          [         1:0] beat_resp[$];  // read: response of each beat
  bit                         drop;
  bit                         late;
  bit                         applied;
  bit          [M_DATA_W-1:0] data     [$];
  bit          [M_STRB_W-1:0] strb     [$];
  bit                         poison   [$];

  function bit [LINE_ADDR_W-1:0] line();
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  // Read delivered with every beat OKAY and no poison
  function bit good();
    if (drop || late) return 1'b0;
    foreach (beat_resp[k]) if (beat_resp[k] != 2'b00) return 1'b0;
    foreach (poison[k]) if (poison[k]) return 1'b0;
    return 1'b1;
  endfunction

  function bit [DRAM_WORD_W-1:0] word(int unsigned i);
    return addr[ADDR_W-1:5] + DRAM_WORD_W'(i);
  endfunction
endclass
