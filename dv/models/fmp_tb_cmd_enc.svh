// testbench firmware's own command encoding; the words mean nothing outside this testbench

// word fields
localparam int ENC_OP_LSB = 0;
localparam int ENC_OP_W = 4;
localparam int ENC_RANK_BIT = 4;
localparam int ENC_PAT_LSB = 8;
localparam int ENC_PAT_W = 3;
localparam int ENC_MR_ADDR_LSB = 16;
localparam int ENC_MR_DATA_LSB = 24;
localparam int ENC_MARK_LSB = 56;
localparam logic [7:0] ENC_MARK = 8'hc5;

// operations
localparam logic [3:0] ENC_NOP = 4'd0;
localparam logic [3:0] ENC_READ = 4'd1;
localparam logic [3:0] ENC_WRITE = 4'd2;
localparam logic [3:0] ENC_MRW = 4'd3;
localparam logic [3:0] ENC_MRR = 4'd4;
localparam logic [3:0] ENC_OSC_START = 4'd5;
localparam logic [3:0] ENC_OSC_READ = 4'd6;
localparam logic [3:0] ENC_REFRESH = 4'd7;

// dram pattern registers: pattern p byte i sits in mode register ENC_PAT_MR_BASE + 9p + i
localparam int ENC_PAT_MR_BASE = 128;
localparam int ENC_NUM_PATTERNS = 8;

// masks the block inserts under: rank select in bit 4, operand in bits 31:24
localparam logic [63:0] ENC_RANK_MASK = 64'h1 << ENC_RANK_BIT;
localparam logic [63:0] ENC_RANK0_SEL = 64'h0;
localparam logic [63:0] ENC_RANK1_SEL = 64'h1 << ENC_RANK_BIT;
localparam logic [63:0] ENC_OPERAND_MASK = 64'hff << ENC_MR_DATA_LSB;
localparam int ENC_OPERAND_SHIFT = ENC_MR_DATA_LSB;
localparam logic [63:0] ENC_REFRESH_MASK = 64'hff00_0000_0000_000f;

function automatic logic [63:0] enc_word(logic [3:0] op, int rank, int pattern, int mr_addr, int mr_data);
  logic [63:0] word;
  word = '0;
  word[ENC_MARK_LSB+:8] = ENC_MARK;
  word[ENC_OP_LSB+:ENC_OP_W] = op;
  word[ENC_RANK_BIT] = rank[0];
  word[ENC_PAT_LSB+:ENC_PAT_W] = pattern[ENC_PAT_W-1:0];
  word[ENC_MR_ADDR_LSB+:8] = mr_addr[7:0];
  word[ENC_MR_DATA_LSB+:8] = mr_data[7:0];
  return word;
endfunction

function automatic logic [63:0] enc_read(int pattern);
  return enc_word(ENC_READ, 0, pattern, 0, 0);
endfunction

function automatic logic [63:0] enc_write(int pattern);
  return enc_word(ENC_WRITE, 0, pattern, 0, 0);
endfunction

function automatic logic [63:0] enc_mrw(int mr_addr, int mr_data);
  return enc_word(ENC_MRW, 0, 0, mr_addr, mr_data);
endfunction

function automatic logic [63:0] enc_mrr(int mr_addr);
  return enc_word(ENC_MRR, 0, 0, mr_addr, 0);
endfunction

function automatic logic [63:0] enc_osc_start();
  return enc_word(ENC_OSC_START, 0, 0, 0, 0);
endfunction

function automatic logic [63:0] enc_osc_read();
  return enc_word(ENC_OSC_READ, 0, 0, 0, 0);
endfunction

function automatic logic [63:0] enc_refresh();
  return enc_word(ENC_REFRESH, 0, 0, 0, 0);
endfunction

function automatic bit enc_is_refresh(logic [63:0] word);
  return (word & ENC_REFRESH_MASK) == (enc_refresh() & ENC_REFRESH_MASK);
endfunction

// command table entry, bit layout of the interface specification
function automatic logic [82:0] enc_entry(logic [63:0] word, int wait_cycles, bit last, bit write, bit capture,
                                          int pattern, bit rank_insert, bit operand_insert, int kind);
  logic [82:0] entry;
  entry = '0;
  entry[63:0] = word;
  entry[71:64] = wait_cycles[7:0];
  entry[72] = last;
  entry[73] = write;
  entry[74] = capture;
  entry[78:75] = pattern[3:0];
  entry[79] = rank_insert;
  entry[80] = operand_insert;
  entry[82:81] = kind[1:0];
  return entry;
endfunction

// entry whose reads return vertical samples (bit 83)
function automatic logic [83:0] enc_vertical(logic [82:0] entry);
  return {1'b1, entry};
endfunction

// command-bus training: enter and exit per rank, and a capture of a pattern over the CA pins
localparam logic [3:0] ENC_CA_ENTER = 4'd9;
localparam logic [3:0] ENC_CA_EXIT = 4'd10;
localparam logic [3:0] ENC_CA_PATTERN = 4'd11;

function automatic logic [63:0] enc_ca_enter();
  return enc_word(ENC_CA_ENTER, 0, 0, 0, 0);
endfunction

function automatic logic [63:0] enc_ca_exit();
  return enc_word(ENC_CA_EXIT, 0, 0, 0, 0);
endfunction

function automatic logic [63:0] enc_ca_pattern(int pattern);
  return enc_word(ENC_CA_PATTERN, 0, pattern, 0, 0);
endfunction
