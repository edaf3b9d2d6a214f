`include "fmp_defs.vh"
`include "fmp_regs.vh"

module fmp_csr_config #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP
) (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire capture,
    input wire [13:0] capture_addr,
    input wire [31:0] wdata,
    output wire rd_hit,
    output wire [31:0] rd_data,
    output wire write_refused,
    input wire train_busy,
    output wire cfg_init_done,
    output wire cfg_rdc_en,
    output wire cfg_osc_en,
    output wire cfg_vref_en,
    output wire [`FMP_MAX_CHANNELS-1:0] cfg_ch_en,
    output wire [`FMP_FSP_W-1:0] cfg_boot_fsp,
    output wire cfg_phymstr_esc_en,
    output wire cfg_refresh_align_en,
    output wire cfg_ca_track_en,
    output wire [2:0] cfg_train_program,
    output wire [`FMP_MAX_LANES-1:0] cfg_train_lanes,
    output wire train_start,
    output wire [2*`FMP_NUM_FREQ-1:0] cfg_freq_map,
    output wire [`FMP_NUM_FREQ-1:0] cfg_freq_valid,
    output wire [`FMP_CMD_W-1:0] cfg_refresh_match,
    output wire [`FMP_CMD_W-1:0] cfg_refresh_mask,
    output wire [`FMP_CMD_W-1:0] cfg_rank_mask,
    output wire [`FMP_CMD_W-1:0] cfg_rank0_sel,
    output wire [`FMP_CMD_W-1:0] cfg_rank1_sel,
    output wire [`FMP_CMD_W-1:0] cfg_operand_mask,
    output wire [5:0] cfg_operand_shift,
    output wire [`FMP_NUM_SLOTS*`FMP_CMDTAB_ADDR_W-1:0] cfg_slot_start,
    output wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len
);

  // channels of the build
  localparam [31:0] CH_ONES = ~(32'hffff_ffff << NUM_CHANNELS);
  localparam [31:0] CH_FIELD = (CH_ONES << `FMP_CTRL_CH_EN_LSB) & `FMP_CTRL_CH_EN_MASK;
  localparam [31:0] CTRL_RESET = `FMP_CTRL_RESET_FIXED | CH_FIELD;
  localparam [31:0] CTRL_MASK = `FMP_CTRL_RW_MASK & ~(`FMP_CTRL_CH_EN_MASK & ~CH_FIELD);

  // bits outside the fields are constant zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl;
  wire [2*32-1:0] freq_map;
  wire [31:0] freq_valid;
  wire [2*32-1:0] refresh_match;
  wire [2*32-1:0] refresh_mask;
  wire [2*32-1:0] rank_mask;
  wire [2*32-1:0] rank0_sel;
  wire [2*32-1:0] rank1_sel;
  wire [2*32-1:0] operand_mask;
  wire [31:0] operand_shift;
  wire [16*32-1:0] slot;
  wire [31:0] train_ctrl;
  wire [31:0] fsp_switch;
  /* verilator lint_on UNUSEDSIGNAL */

  wire ctrl_hit;
  wire [31:0] ctrl_data;
  wire freq_map_hit;
  wire [31:0] freq_map_data;
  wire freq_valid_hit;
  wire [31:0] freq_valid_data;
  wire refresh_match_hit;
  wire [31:0] refresh_match_data;
  wire refresh_mask_hit;
  wire [31:0] refresh_mask_data;
  wire rank_mask_hit;
  wire [31:0] rank_mask_data;
  wire rank0_sel_hit;
  wire [31:0] rank0_sel_data;
  wire rank1_sel_hit;
  wire [31:0] rank1_sel_data;
  wire operand_mask_hit;
  wire [31:0] operand_mask_data;
  wire operand_shift_hit;
  wire [31:0] operand_shift_data;
  wire slot_hit;
  wire [31:0] slot_data;
  wire train_ctrl_hit;
  wire [31:0] train_ctrl_data;
  wire fsp_switch_hit;
  wire [31:0] fsp_switch_data;

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_CTRL_WORD),
      .RESETS(CTRL_RESET),
      .MASK  (CTRL_MASK)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(ctrl_hit),
      .rd_data(ctrl_data),
      .value(ctrl)
  );

  // a CTRL write whose BOOT_FSP names a set point the build lacks is refused whole
  localparam [`FMP_CTRL_BOOT_FSP_W:0] FSP_COUNT = NUM_FSP;
  reg boot_fsp_absent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      boot_fsp_absent_reg <= 1'b0;
    end else if (capture) begin
      boot_fsp_absent_reg <= ({1'b0, wdata[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W]} >= FSP_COUNT);
    end
  end

  assign write_refused = ctrl_hit & boot_fsp_absent_reg;

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_FREQ_MAP_WORD),
      .RESETS(`FMP_FREQ_MAP_RESET_VEC),
      .MASK  (`FMP_FREQ_MAP_RW_MASK)
  ) u_freq_map (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(freq_map_hit),
      .rd_data(freq_map_data),
      .value(freq_map)
  );

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_FREQ_VALID_WORD),
      .RESETS(`FMP_FREQ_VALID_RESET),
      .MASK  (`FMP_FREQ_VALID_RW_MASK)
  ) u_freq_valid (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(freq_valid_hit),
      .rd_data(freq_valid_data),
      .value(freq_valid)
  );

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_REFRESH_MATCH_WORD),
      .RESETS(`FMP_REFRESH_MATCH_RESET_VEC),
      .MASK  (`FMP_REFRESH_MATCH_RW_MASK)
  ) u_refresh_match (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(refresh_match_hit),
      .rd_data(refresh_match_data),
      .value(refresh_match)
  );

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_REFRESH_MASK_WORD),
      .RESETS(`FMP_REFRESH_MASK_RESET_VEC),
      .MASK  (`FMP_REFRESH_MASK_RW_MASK)
  ) u_refresh_mask (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(refresh_mask_hit),
      .rd_data(refresh_mask_data),
      .value(refresh_mask)
  );

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_RANK_MASK_WORD),
      .RESETS(`FMP_RANK_MASK_RESET_VEC),
      .MASK  (`FMP_RANK_MASK_RW_MASK)
  ) u_rank_mask (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(rank_mask_hit),
      .rd_data(rank_mask_data),
      .value(rank_mask)
  );

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_RANK0_SEL_WORD),
      .RESETS(`FMP_RANK0_SEL_RESET_VEC),
      .MASK  (`FMP_RANK0_SEL_RW_MASK)
  ) u_rank0_sel (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(rank0_sel_hit),
      .rd_data(rank0_sel_data),
      .value(rank0_sel)
  );

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_RANK1_SEL_WORD),
      .RESETS(`FMP_RANK1_SEL_RESET_VEC),
      .MASK  (`FMP_RANK1_SEL_RW_MASK)
  ) u_rank1_sel (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(rank1_sel_hit),
      .rd_data(rank1_sel_data),
      .value(rank1_sel)
  );

  fmp_csr_array #(
      .COUNT (2),
      .BASE  (`FMP_REG_OPERAND_MASK_WORD),
      .RESETS(`FMP_OPERAND_MASK_RESET_VEC),
      .MASK  (`FMP_OPERAND_MASK_RW_MASK)
  ) u_operand_mask (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(operand_mask_hit),
      .rd_data(operand_mask_data),
      .value(operand_mask)
  );

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_OPERAND_SHIFT_WORD),
      .RESETS(`FMP_OPERAND_SHIFT_RESET),
      .MASK  (`FMP_OPERAND_SHIFT_RW_MASK)
  ) u_operand_shift (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(operand_shift_hit),
      .rd_data(operand_shift_data),
      .value(operand_shift)
  );

  fmp_csr_array #(
      .COUNT (16),
      .BASE  (`FMP_REG_SLOT_WORD),
      .RESETS(`FMP_SLOT_RESET_VEC),
      .MASK  (`FMP_SLOT_RW_MASK)
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(slot_hit),
      .rd_data(slot_data),
      .value(slot)
  );

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_TRAIN_CTRL_WORD),
      .RESETS(`FMP_TRAIN_CTRL_RESET),
      .MASK  (`FMP_TRAIN_CTRL_RW_MASK)
  ) u_train_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(train_ctrl_hit),
      .rd_data(train_ctrl_data),
      .value(train_ctrl)
  );

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_FSP_SWITCH_WORD),
      .RESETS(`FMP_FSP_SWITCH_RESET),
      .MASK  (`FMP_FSP_SWITCH_RW_MASK)
  ) u_fsp_switch (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(fsp_switch_hit),
      .rd_data(fsp_switch_data),
      .value(fsp_switch)
  );

  // training start
  reg train_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      train_start_reg <= 1'b0;
    end else begin
      train_start_reg <= write && train_ctrl_hit && wdata[`FMP_TRAIN_CTRL_START_LSB];
    end
  end

  // START reads a firmware program held or running, and the pulse covers the cycle before busy
  // rises
  wire [31:0] train_running = {31'd0, train_busy | train_start_reg} << `FMP_TRAIN_CTRL_START_LSB;

  // control
  assign cfg_init_done = ctrl[`FMP_CTRL_INIT_DONE_LSB];
  assign cfg_rdc_en = ctrl[`FMP_CTRL_RDC_EN_LSB];
  assign cfg_osc_en = ctrl[`FMP_CTRL_OSC_EN_LSB];
  assign cfg_vref_en = ctrl[`FMP_CTRL_VREF_EN_LSB];
  assign cfg_ch_en = ctrl[`FMP_CTRL_CH_EN_LSB+:`FMP_CTRL_CH_EN_W];
  assign cfg_boot_fsp = ctrl[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W];
  assign cfg_phymstr_esc_en = ctrl[`FMP_CTRL_PHYMSTR_ESC_EN_LSB];
  assign cfg_refresh_align_en = ctrl[`FMP_CTRL_REFRESH_ALIGN_EN_LSB];
  assign cfg_ca_track_en = ctrl[`FMP_CTRL_CA_TRACK_EN_LSB];
  assign cfg_train_program = train_ctrl[`FMP_TRAIN_CTRL_PROGRAM_LSB+:`FMP_TRAIN_CTRL_PROGRAM_W];
  assign cfg_train_lanes = train_ctrl[`FMP_TRAIN_CTRL_LANES_LSB+:`FMP_TRAIN_CTRL_LANES_W];
  assign train_start = train_start_reg;

  // frequency map and command masks
  assign cfg_freq_map = freq_map;
  assign cfg_freq_valid = freq_valid;
  assign cfg_refresh_match = refresh_match;
  assign cfg_refresh_mask = refresh_mask;
  assign cfg_rank_mask = rank_mask;
  assign cfg_rank0_sel = rank0_sel;
  assign cfg_rank1_sel = rank1_sel;
  assign cfg_operand_mask = operand_mask;
  assign cfg_operand_shift = operand_shift[`FMP_OPERAND_SHIFT_SHIFT_LSB+:`FMP_OPERAND_SHIFT_SHIFT_W];

  // sequence slots
  genvar i;

  generate
    for (i = 0; i < `FMP_NUM_SLOTS; i = i + 1) begin : g_slot
      assign cfg_slot_start[`FMP_CMDTAB_ADDR_W*i+:`FMP_CMDTAB_ADDR_W] =
          slot[32*i+`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W];
      assign cfg_slot_len[`FMP_SEQ_LEN_W*i+:`FMP_SEQ_LEN_W] =
          slot[32*i+`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W];
    end
  endgenerate

  // read
  assign rd_hit = ctrl_hit | freq_map_hit | freq_valid_hit | refresh_match_hit |
      refresh_mask_hit | rank_mask_hit | rank0_sel_hit | rank1_sel_hit | operand_mask_hit |
      operand_shift_hit | slot_hit | train_ctrl_hit | fsp_switch_hit;

  assign rd_data = ctrl_data | freq_map_data | freq_valid_data | refresh_match_data |
      refresh_mask_data | rank_mask_data | rank0_sel_data | rank1_sel_data | operand_mask_data |
      operand_shift_data | slot_data | (train_ctrl_hit ? train_ctrl_data | train_running : 32'd0) |
      fsp_switch_data;

endmodule
