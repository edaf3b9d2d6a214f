`include "fmp_defs.vh"

module fmp_train_word #(
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // operation in progress
    input wire [3:0] op,
    input wire [`FMP_GROUP_SEL_W-1:0] op_group,
    input wire [`FMP_CODES_PER_GROUP-1:0] op_mask,
    input wire [1:0] op_src,
    input wire [1:0] op_mode,
    input wire [1:0] op_operand,
    input wire op_restore,
    input wire [`FMP_TRAIN_PROG_W-1:0] program_select,
    input wire lost,
    input wire aborted,
    input wire [`FMP_CODE_W-1:0] point_code,
    input wire [8:0] point_offset,
    input wire relative,
    input wire ca_unknown,
    input wire [`FMP_CODE_W-1:0] vref_value,

    // saved-word writes from the code file
    input wire saved_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past the build are never read or issued
    input wire [`FMP_LANE_W-1:0] saved_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_GROUP_W-1:0] saved_data,

    // lane issue
    input wire lane_issue,
    input wire divert,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past the build are never read or issued
    input wire [`FMP_LANE_W-1:0] issue_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s1_valid,

    // selected lane of the evaluation datapath
    input wire [`FMP_GROUP_W-1:0] sel_left,
    input wire [`FMP_GROUP_W-1:0] sel_right,
    input wire [`FMP_CODES_PER_GROUP-1:0] sel_seen,
    input wire [`FMP_CODE_W-1:0] sel_vref,
    input wire sel_failed,
    input wire [NUM_RANKS*`FMP_CODE_W-1:0] restore_vref,
    input wire [NUM_RANKS*`FMP_CODE_W-1:0] dram_vref,
    input wire [NUM_RANKS-1:0] vref_unknown,
    input wire [NUM_RANKS-1:0] vref_saved,

    // sweep beat
    output wire beat_valid,
    output wire [`FMP_LANE_W-1:0] beat_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] beat_group,
    output wire [`FMP_GROUP_W-1:0] beat_data,

    // code write
    output wire [`FMP_LANE_W-1:0] wr_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] wr_group,
    output wire [`FMP_GROUP_W-1:0] wr_data,
    output wire wr_dirty,

    // results word, registered on its way to the store
    input wire store_write,
    input wire [1:0] store_word,
    output wire result_valid,
    output wire [`FMP_LANE_W-1:0] result_lane,
    output wire [1:0] result_word,
    output wire [`FMP_GROUP_W-1:0] result_data
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam CW = `FMP_CODE_W;
  localparam LW = `FMP_LANE_W;
  localparam LANE_BITS = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam SAVED_ADDR_W = LANE_BITS + 1;
  localparam CA_BITS = `FMP_CA_BITS;
  localparam [CODES-1:0] CA_IDLE = (NUM_RANKS > 1) ? {CODES{1'b0}} : (1 << `FMP_CA_CS1);
  localparam [1:0] OPND_CENTER = 2'd1;

  wire ca = (program_select == `FMP_TRAIN_CA);

  // lane-pipeline users
  localparam [1:0] USE_BEAT = 2'd0;
  localparam [1:0] USE_WRITE = 2'd1;
  localparam [1:0] USE_STORE = 2'd2;

  reg s1_valid_reg;
  reg [1:0] s1_use_reg;
  reg [LW-1:0] s1_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] s1_group_reg;
  reg [CODES-1:0] s1_mask_reg;
  reg [1:0] s1_src_reg;
  reg s1_restore_reg;
  reg s1_center_reg;
  reg beat_valid_reg;
  reg [LW-1:0] beat_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] beat_group_reg;
  reg [`FMP_GROUP_W-1:0] beat_data_reg;
  reg [LW-1:0] wr_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] wr_group_reg;
  reg [`FMP_GROUP_W-1:0] wr_data_reg;
  reg wr_dirty_reg;
  reg result_valid_reg;
  reg [LW-1:0] result_lane_reg;
  reg [1:0] result_word_reg;
  reg [`FMP_GROUP_W-1:0] result_data_reg;

  // saved words, two per lane: the swept RD or WR word and the BYTE word
  wire [SAVED_ADDR_W-1:0] saved_write_addr = {
    saved_lane[LANE_BITS-1:0], op_group == `FMP_GROUP_BYTE
  };
  wire [SAVED_ADDR_W-1:0] saved_read_addr = {
    issue_lane[LANE_BITS-1:0], (op == `FMP_UOP_STORE) | (op_group == `FMP_GROUP_BYTE)
  };
  wire [`FMP_GROUP_W-1:0] saved_word;

  fmp_ram_sp #(
      .DEPTH (NUM_LANES * 2),
      .WIDTH (`FMP_GROUP_W),
      .ADDR_W(SAVED_ADDR_W)
  ) u_saved (
      .clk(clk),
      .enable(saved_write | lane_issue),
      .write_enable(saved_write),
      .addr(saved_write ? saved_write_addr : saved_read_addr),
      .write_data(saved_data),
      .read_data(saved_word)
  );

  // stage 1: the saved word with the masked codes replaced
  wire [CODES-1:0] s1_mask = s1_mask_reg & ~(ca ? CA_IDLE : {CODES{1'b0}});
  wire ca_centered = s1_center_reg & (&sel_seen[CA_BITS-1:0]);
  reg [`FMP_GROUP_W-1:0] built_word;
  reg [CW-1:0] left_code;
  reg [CW-1:0] right_code;
  reg [CW-1:0] center_code;
  reg [CW-1:0] relative_code;
  reg signed [CW+1:0] relative_sum;
  reg [CW-1:0] value;
  reg [CW-1:0] base;
  integer k;
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      left_code = sel_left[k*CW+:CW];
      right_code = sel_right[k*CW+:CW];
      center_code = {1'b0, left_code[CW-1:1]} + {1'b0, right_code[CW-1:1]} +
          {{(CW - 1) {1'b0}}, left_code[0] & right_code[0]};
      relative_sum = $signed({2'b00, saved_word[k*CW+:CW]}) +
          $signed({point_offset[8], point_offset});
      relative_code = relative_sum[CW+1] ? {CW{1'b0}} :
          relative_sum[CW] ? {CW{1'b1}} : relative_sum[CW-1:0];
      case (s1_src_reg)
        `FMP_USRC_POINT: value = relative ? relative_code : point_code;
        `FMP_USRC_VREF: value = vref_value;
        `FMP_USRC_CENTER: value = center_code;
        default: value = sel_vref;
      endcase

      // the CS sweep carries the CA bits at their new centers when every one of them passed
      base = (ca_centered && k < CA_BITS) ? center_code : saved_word[k*CW+:CW];
      built_word[k*CW+:CW] = s1_mask[k] ? value : base;
    end
  end

  wire use_saved = lost | (s1_restore_reg & sel_failed) | ((s1_use_reg == USE_WRITE) & ca_unknown);
  wire [`FMP_GROUP_W-1:0] s1_word = use_saved ? saved_word : built_word;

  // rank of the selected lane
  wire [CW-1:0] lane_restore_vref;
  wire [CW-1:0] lane_dram_vref;
  wire lane_vref_unknown;
  wire lane_vref_saved;
  generate
    if (NUM_RANKS > 1) begin : g_ranks
      assign lane_restore_vref = s1_lane_reg[1] ? restore_vref[2*CW-1:CW] : restore_vref[CW-1:0];
      assign lane_dram_vref = s1_lane_reg[1] ? dram_vref[2*CW-1:CW] : dram_vref[CW-1:0];
      assign lane_vref_unknown = s1_lane_reg[1] ? vref_unknown[1] : vref_unknown[0];
      assign lane_vref_saved = s1_lane_reg[1] ? vref_saved[1] : vref_saved[0];
    end else begin : g_one_rank
      assign lane_restore_vref = restore_vref[CW-1:0];
      assign lane_dram_vref = dram_vref[CW-1:0];
      assign lane_vref_unknown = vref_unknown[0];
      assign lane_vref_saved = vref_saved[0];
    end
  endgenerate

  // with the DRAM VREF unknown, the saved one is reported for firmware to write back
  wire [CW-1:0] rank_result_vref = ~lane_vref_unknown ? lane_restore_vref :
      lane_vref_saved ? lane_dram_vref : {CW{1'b0}};

  // results words of the selected lane
  reg [`FMP_GROUP_W-1:0] result_left;
  reg [`FMP_GROUP_W-1:0] result_right;
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      result_left[k*CW+:CW]  = (sel_seen[k] & ~aborted) ? sel_left[k*CW+:CW] : {CW{1'b0}};
      result_right[k*CW+:CW] = (sel_seen[k] & ~aborted) ? sel_right[k*CW+:CW] : {CW{1'b0}};
    end
  end

  reg [CW-1:0] result_vref;
  always @(*) begin
    case (op_mode)
      `FMP_UMODE_LANE: result_vref = sel_failed ? saved_word[`FMP_BYTE_RD_VREF*CW+:CW] : sel_vref;
      `FMP_UMODE_RANK: result_vref = rank_result_vref;
      default: result_vref = {CW{1'b0}};
    endcase
  end

  wire result_failed = sel_failed | lane_vref_unknown | ca_unknown;
  wire [`FMP_GROUP_W-1:0] result_flags = {
    {(`FMP_GROUP_W - `FMP_RESULT_CA_UNKNOWN - 1) {1'b0}},
    ca_unknown,
    lane_vref_unknown,
    {`FMP_RESULT_VREF_UNKNOWN{1'b0}}
  };
  wire [`FMP_GROUP_W-1:0] result_info = result_flags | {
    {(`FMP_GROUP_W - `FMP_RESULT_FAIL - 1) {1'b0}},
    result_failed,
    {(`FMP_RESULT_FAIL - `FMP_RESULT_PROG_LSB - `FMP_TRAIN_PROG_W) {1'b0}},
    program_select,
    result_vref
  };

  wire [`FMP_GROUP_W-1:0] store_data = (store_word == 2'd0) ? result_left :
      (store_word == 2'd1) ? result_right : result_info;

  // lane pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= lane_issue & ~divert;
      beat_valid_reg <= s1_valid_reg & (s1_use_reg == USE_BEAT);
      result_valid_reg <= store_write;
    end
  end

  always @(posedge clk) begin
    if (lane_issue) begin
      s1_lane_reg <= issue_lane;
      s1_group_reg <= op_group;
      s1_mask_reg <= op_mask;
      s1_src_reg <= op_src;
      s1_restore_reg <= op_restore;
      s1_center_reg <= (op == `FMP_UOP_BEAT) & (op_operand == OPND_CENTER);
      s1_use_reg <= (op == `FMP_UOP_BEAT) ? USE_BEAT : (op == `FMP_UOP_WRITE) ? USE_WRITE :
          USE_STORE;
    end
    if (s1_valid_reg && s1_use_reg == USE_BEAT) begin
      beat_lane_reg  <= s1_lane_reg;
      beat_group_reg <= s1_group_reg;
      beat_data_reg  <= s1_word;
    end
    if (s1_valid_reg && s1_use_reg == USE_WRITE) begin
      wr_lane_reg  <= s1_lane_reg;
      wr_group_reg <= s1_group_reg;
      wr_data_reg  <= s1_word;
      wr_dirty_reg <= lost | ca_unknown;
    end
    if (store_write) begin
      result_lane_reg <= s1_lane_reg;
      result_word_reg <= store_word;
      result_data_reg <= store_data;
    end
  end

  assign s1_valid = s1_valid_reg;
  assign result_valid = result_valid_reg;
  assign result_lane = result_lane_reg;
  assign result_word = result_word_reg;
  assign result_data = result_data_reg;
  assign beat_valid = beat_valid_reg;
  assign beat_lane = beat_lane_reg;
  assign beat_group = beat_group_reg;
  assign beat_data = beat_data_reg;
  assign wr_lane = wr_lane_reg;
  assign wr_group = wr_group_reg;
  assign wr_data = wr_data_reg;
  assign wr_dirty = wr_dirty_reg;

endmodule
