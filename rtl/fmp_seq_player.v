`include "fmp_defs.vh"

module fmp_seq_player #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_CMD_W-1:0] cfg_rank_mask,
    input wire [`FMP_CMD_W-1:0] cfg_operand_mask,
    input wire port_enable,

    input wire start,
    input wire [`FMP_CMDTAB_ADDR_W-1:0] start_addr,
    input wire abort,
    input wire [`FMP_CMD_W-1:0] rank_word,
    input wire [`FMP_CMD_W-1:0] operand_word,
    input wire [`FMP_PAT_DEPTH*`FMP_WRDATA_W-1:0] pattern_flat,
    input wire tag_full,
    output wire busy,

    // table port, granted whenever asked
    output wire fetch_valid,
    output wire [`FMP_CMDTAB_ADDR_W-1:0] fetch_addr,
    input wire [`FMP_ENTRY_W-1:0] fetch_data,

    output wire push_valid,
    output wire [`FMP_PAT_ADDR_W-1:0] push_pat,
    output wire [`FMP_KIND_W-1:0] push_kind,
    output wire push_vertical,

    output wire [NUM_CHANNELS-1:0] m_cmd_valid,
    output wire [NUM_CHANNELS*`FMP_CMD_W-1:0] m_cmd_data,
    output wire [NUM_CHANNELS-1:0] m_cmd_vertical,
    output wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
    output wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] m_cmd_wrdata
);

  localparam [`FMP_ENTRY_WAIT_W-1:0] WAIT_NONE = {`FMP_ENTRY_WAIT_W{1'b0}};

  reg playing_reg;
  reg fetch_stop_reg;
  reg fetch_inflight_reg;
  reg [`FMP_CMDTAB_ADDR_W-1:0] fetch_addr_reg;

  // two-entry prefetch buffer, entry 0 is the head
  reg [1:0] buffer_count_reg;
  reg [`FMP_ENTRY_W-1:0] buffer0_reg;
  reg [`FMP_ENTRY_W-1:0] buffer1_reg;
  reg [`FMP_ENTRY_WAIT_W-1:0] wait_reg;

  // issue stage
  reg issue_valid_reg;
  reg issue_write_reg;
  reg issue_capture_reg;
  reg issue_vertical_reg;
  reg [`FMP_PAT_ADDR_W-1:0] issue_pat_reg;
  reg [`FMP_KIND_W-1:0] issue_kind_reg;
  reg [`FMP_CMD_W-1:0] issue_word_reg;
  reg [`FMP_WRDATA_W-1:0] issue_wrdata_reg;

  wire [`FMP_CMD_W-1:0] head_word = buffer0_reg[`FMP_ENTRY_CMD_LSB+:`FMP_CMD_W];
  wire [`FMP_ENTRY_WAIT_W-1:0] head_wait = buffer0_reg[`FMP_ENTRY_WAIT_LSB+:`FMP_ENTRY_WAIT_W];
  wire head_last = buffer0_reg[`FMP_ENTRY_LAST];
  wire head_write = buffer0_reg[`FMP_ENTRY_WRITE];
  wire head_capture = buffer0_reg[`FMP_ENTRY_CAPTURE];
  wire [`FMP_PAT_ADDR_W-1:0] head_pat = buffer0_reg[`FMP_ENTRY_PAT_LSB+:`FMP_PAT_ADDR_W];
  wire head_rank_insert = buffer0_reg[`FMP_ENTRY_RANK_INS];
  wire head_operand_insert = buffer0_reg[`FMP_ENTRY_OPERAND_INS];
  wire [`FMP_KIND_W-1:0] head_kind = buffer0_reg[`FMP_ENTRY_KIND_LSB+:`FMP_KIND_W];
  wire head_vertical = buffer0_reg[`FMP_ENTRY_VERTICAL];

  wire head_valid = (buffer_count_reg != 2'd0);
  wire issue = playing_reg & ~abort & head_valid & (wait_reg == WAIT_NONE) &
      ~(head_capture & tag_full);
  wire capture = fetch_inflight_reg & playing_reg;

  // at most two entries buffered or in flight after this cycle
  wire fetch_room = (buffer_count_reg == 2'd0) |
      ((buffer_count_reg == 2'd1) & (~fetch_inflight_reg | issue)) |
      ((buffer_count_reg == 2'd2) & ~fetch_inflight_reg & issue);

  // entries past the last one are fetched speculatively and dropped
  assign fetch_valid = playing_reg & ~abort & ~fetch_stop_reg & fetch_room;
  assign fetch_addr  = fetch_addr_reg;

  wire [`FMP_WRDATA_W-1:0] pattern_word[0:`FMP_PAT_DEPTH-1];
  genvar index;
  generate
    for (index = 0; index < `FMP_PAT_DEPTH; index = index + 1) begin : g_pattern
      assign pattern_word[index] = pattern_flat[index*`FMP_WRDATA_W+:`FMP_WRDATA_W];
    end
  endgenerate

  // rank, then operand insertion
  wire [`FMP_CMD_W-1:0] ranked_word = head_rank_insert ?
      ((head_word & ~cfg_rank_mask) | rank_word) : head_word;
  wire [`FMP_CMD_W-1:0] inserted_word = head_operand_insert ?
      ((ranked_word & ~cfg_operand_mask) | operand_word) : ranked_word;

  // playback control
  always @(posedge clk) begin
    if (!rst_n) begin
      playing_reg <= 1'b0;
      fetch_stop_reg <= 1'b0;
      fetch_inflight_reg <= 1'b0;
      fetch_addr_reg <= {`FMP_CMDTAB_ADDR_W{1'b0}};
      buffer_count_reg <= 2'd0;
      wait_reg <= WAIT_NONE;
    end else begin
      fetch_inflight_reg <= fetch_valid;

      if (start) begin
        playing_reg <= 1'b1;
        fetch_stop_reg <= 1'b0;
        fetch_addr_reg <= start_addr;
        buffer_count_reg <= 2'd0;
        wait_reg <= WAIT_NONE;
      end else begin
        if (abort || (issue && head_last)) begin
          playing_reg <= 1'b0;
        end

        if (fetch_valid) begin
          fetch_addr_reg <= fetch_addr_reg + 1'b1;
        end

        if (capture && fetch_data[`FMP_ENTRY_LAST]) begin
          fetch_stop_reg <= 1'b1;
        end

        if (!playing_reg || abort || (issue && head_last)) begin
          buffer_count_reg <= 2'd0;
        end else if (capture && !issue) begin
          buffer_count_reg <= buffer_count_reg + 2'd1;
        end else if (issue && !capture) begin
          buffer_count_reg <= buffer_count_reg - 2'd1;
        end

        if (issue) begin
          wait_reg <= head_wait;
        end else if (wait_reg != WAIT_NONE) begin
          wait_reg <= wait_reg - 1'b1;
        end
      end
    end
  end

  // buffer data, not reset
  always @(posedge clk) begin
    if (issue) begin
      buffer0_reg <= (buffer_count_reg == 2'd2) ? buffer1_reg : fetch_data;
    end else if (capture) begin
      if (buffer_count_reg == 2'd0) begin
        buffer0_reg <= fetch_data;
      end else begin
        buffer1_reg <= fetch_data;
      end
    end
  end

  // issue stage
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      issue_write_reg <= 1'b0;
      issue_capture_reg <= 1'b0;
      issue_vertical_reg <= 1'b0;
    end else begin
      issue_valid_reg <= issue;
      issue_write_reg <= issue & head_write;
      issue_capture_reg <= issue & head_capture;
      issue_vertical_reg <= issue & head_vertical;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issue_word_reg <= inserted_word;
      issue_pat_reg  <= head_pat;
      issue_kind_reg <= head_kind;
    end
    if (issue && head_write) begin
      issue_wrdata_reg <= pattern_word[head_pat];
    end
  end

  assign busy = playing_reg | issue_valid_reg;

  assign push_valid = issue_capture_reg;
  assign push_pat = issue_pat_reg;
  assign push_kind = issue_kind_reg;
  assign push_vertical = issue_vertical_reg;

  // the abort follows a grant loss by a cycle, so the live grant gates the port
  assign m_cmd_valid = {NUM_CHANNELS{issue_valid_reg & port_enable}} & cfg_ch_en;
  assign m_cmd_data = {NUM_CHANNELS{issue_word_reg}};
  assign m_cmd_vertical = {NUM_CHANNELS{issue_vertical_reg & port_enable}} & cfg_ch_en;
  assign m_cmd_wrdata_valid = {NUM_CHANNELS{issue_write_reg & port_enable}} & cfg_ch_en;
  assign m_cmd_wrdata = {NUM_CHANNELS{issue_wrdata_reg}};

endmodule
