// Backdoor view of the slice's arrays by line, way, beat and chunk
typedef bit [1023:0] bd_word_t;

localparam int BD_LLT = 0;
localparam int BD_SF_TAG_A = 1;
localparam int BD_SF_TAG_B = 2;
localparam int BD_SF_STATE = 3;
localparam int BD_LLD = 4;
// Line buffer halves (bank 0 and 1), write-queue data, LLC RRIP state and SF PLRU state
localparam int BD_BUF = 5;
localparam int BD_WQ = 6;
localparam int BD_RRIP = 7;
localparam int BD_PLRU = 8;

// LLC tag field of one way: {check[6:0], dirty, valid, tag[26:0]}
localparam int LLT_FIELD_W = 36;
localparam int LLT_VALID_BIT = 27;
localparam int LLT_DIRTY_BIT = 28;

// LLC data chunk: {check[7:0], poison, data[63:0]}
localparam int LLD_POISON_BIT = 64;

// The hierarchy is known only in tb_top, which fills this in
virtual class vh_tb_backdoor;
  pure virtual function int width(int ram);
  pure virtual function int depth(int ram);
  pure virtual function bd_word_t peek(int ram, int bank, int index);
  pure virtual function void poke(int ram, int bank, int index, bd_word_t w);
  pure virtual function void ref_forget(line_t line);
  pure virtual function void ref_uncontained(bit sure);
  pure virtual function void ref_stray_axi(bit allow);
endclass

class vh_tb_arrays;
  vh_tb_env env;
  vh_tb_backdoor bd;

  function new(vh_tb_env env);
    this.env = env;
  endfunction

  function int set_of(line_t line);
    return int'(line[VH_SLICE_W+:VH_SET_W_FULL]) & ((1 << env.set_w) - 1);
  endfunction

  function bit [26:0] tag_of(line_t line);
    return 27'(line >> (VH_SLICE_W + env.set_w));
  endfunction

  function void flip(int ram, int bank, int index, int pos);
    bd_word_t w = bd.peek(ram, bank, index);
    w[pos] = !w[pos];
    bd.poke(ram, bank, index, w);
  endfunction

  // LLC tags, eight ways per word
  function bit [LLT_FIELD_W-1:0] llt_field(int set, int way);
    bd_word_t w = bd.peek(BD_LLT, way / 8, set);
    return w[(way%8)*LLT_FIELD_W+:LLT_FIELD_W];
  endfunction

  function int llt_way(line_t line);
    int set = set_of(line);
    for (int w = 0; w < VH_WAY_N; w++) begin
      bit [LLT_FIELD_W-1:0] f = llt_field(set, w);
      if (f[LLT_VALID_BIT] && f[26:0] == tag_of(line)) return w;
    end
    return -1;
  endfunction

  function bit llc_dirty(line_t line);
    int way = llt_way(line);
    if (way < 0) return 0;
    return llt_field(set_of(line), way) [LLT_DIRTY_BIT];
  endfunction

  // Poison bits of the LLC copy of a line, chunk 0 first, or 0 on a miss
  function lpsn_t llc_poison(line_t line);
    lpsn_t p = '0;
    int way = llt_way(line);
    if (way < 0) return p;
    for (int c = 0; c < 8; c++) begin
      bit [VH_CHUNK_CW-1:0] chunk = lld_chunk(set_of(line), way, c / 4, c % 4);
      p[c] = chunk[LLD_POISON_BIT];
    end
    return p;
  endfunction

  function void llt_flip(int set, int way, int pos);
    flip(BD_LLT, way / 8, set, (way % 8) * LLT_FIELD_W + pos);
  endfunction

  // SF tags, eight ways per word, kept in two copies
  function int sf_field_w();
    return bd.width(BD_SF_TAG_A) / 8;
  endfunction

  function bd_word_t sf_field(int copy, int set, int way);
    int fw = sf_field_w();
    bd_word_t w = bd.peek(copy ? BD_SF_TAG_B : BD_SF_TAG_A, way / 8, set);
    bd_word_t mask = (bd_word_t'(1) << fw) - 1;
    return (w >> ((way % 8) * fw)) & mask;
  endfunction

  function void sf_flip(int copy, int set, int way, int pos);
    flip(copy ? BD_SF_TAG_B : BD_SF_TAG_A, way / 8, set, (way % 8) * sf_field_w() + pos);
  endfunction

  // One bit flipped in every word of an array whose layout the tests do not know
  function void flip_every_word(int ram, int bank, int pos);
    for (int i = 0; i < bd.depth(ram); i++) flip(ram, bank, i, pos);
  endfunction

  // SF state, four ways per word
  function void sf_state_flip(int set, int way, int pos);
    int fw = bd.width(BD_SF_STATE) / 4;
    flip(BD_SF_STATE, way / 4, set, (way % 4) * fw + pos);
  endfunction

  // LLC data, four banks by set, 292 bits per beat
  function int lld_index(int set, int way, int beat);
    return ((set >> 2) << 5) | (way << 1) | beat;
  endfunction

  function bit [VH_CHUNK_CW-1:0] lld_chunk(int set, int way, int beat, int chunk);
    bd_word_t w = bd.peek(BD_LLD, set % 4, lld_index(set, way, beat));
    return w[chunk*VH_CHUNK_CW+:VH_CHUNK_CW];
  endfunction

  function void lld_flip(int set, int way, int beat, int chunk, int pos);
    flip(BD_LLD, set % 4, lld_index(set, way, beat), chunk * VH_CHUNK_CW + pos);
  endfunction
endclass
