`include "fmp_defs.vh"

module fmp_cmd_inject #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_NUM_SLOTS*`FMP_CMDTAB_ADDR_W-1:0] cfg_slot_start,
    input wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,
    input wire [`FMP_CMD_W-1:0] cfg_rank_mask,
    input wire [`FMP_CMD_W-1:0] cfg_rank0_sel,
    input wire [`FMP_CMD_W-1:0] cfg_rank1_sel,
    input wire [`FMP_CMD_W-1:0] cfg_operand_mask,
    input wire [5:0] cfg_operand_shift,
    input wire [`FMP_CMD_W-1:0] cfg_refresh_match,
    input wire [`FMP_CMD_W-1:0] cfg_refresh_mask,
    input wire [`FMP_READ_LAT_W-1:0] cfg_read_latency,
    input wire [`FMP_READ_TOL_W-1:0] cfg_read_tolerance,
    input wire [`FMP_FSP_W-1:0] cur_fsp,

    // indirect access
    input wire ind_valid,
    input wire ind_write,
    input wire [`FMP_IND_TARGET_W-1:0] ind_target,
    /* verilator lint_off UNUSEDSIGNAL */
    // index ranges are checked by the csr block and data past an entry is unused
    input wire [`FMP_IND_INDEX_W-1:0] ind_index,
    input wire [`FMP_IND_DATA_W-1:0] ind_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire ind_cmd_done,
    output wire [`FMP_IND_DATA_W-1:0] ind_cmd_rdata,

    // window
    input wire meas_grant,
    input wire win_lost,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire inj_busy,
    output wire refresh_seen,

    // sequence requests
    input wire [`FMP_NUM_REQ-1:0] seq_req_valid,
    input wire [`FMP_NUM_REQ*`FMP_SLOT_W-1:0] seq_req_slot,
    input wire [`FMP_NUM_REQ-1:0] seq_req_rank,
    input wire [`FMP_NUM_REQ*`FMP_OPERAND_W-1:0] seq_req_operand,
    output wire [`FMP_NUM_REQ-1:0] seq_req_ready,
    output wire [`FMP_NUM_REQ-1:0] seq_done,
    output wire [`FMP_NUM_REQ-1:0] seq_ok,
    output wire [`FMP_NUM_REQ-1:0] seq_refused,

    // routed returns
    output wire [NUM_CHANNELS-1:0] ret_valid,
    output wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    output wire [NUM_CHANNELS-1:0] ret_rank,
    output wire [NUM_CHANNELS-1:0] ret_vertical,
    output wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    output wire [NUM_CHANNELS*`FMP_FSP_W-1:0] ret_fsp,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_early,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_late,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected,

    output wire err_rd_return,
    output wire err_seq_overrun,

    // command port and monitor
    output wire [NUM_CHANNELS-1:0] m_cmd_valid,
    output wire [NUM_CHANNELS*`FMP_CMD_W-1:0] m_cmd_data,
    output wire [NUM_CHANNELS-1:0] m_cmd_vertical,
    output wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
    output wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] m_cmd_wrdata,
    input wire [NUM_CHANNELS-1:0] s_mon_valid,
    input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] s_mon_data,

    // read return
    input wire [NUM_CHANNELS-1:0] s_rd_valid,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_early,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_late
);

  localparam [`FMP_SEQ_LEN_W-1:0] LEN_ZERO = {`FMP_SEQ_LEN_W{1'b0}};

  // requesters whose rank 0 request opens a measurement over every rank
  localparam [`FMP_NUM_REQ-1:0] MEAS_REQ = (1 << `FMP_REQ_RDC) | (1 << `FMP_REQ_OSC) |
      (1 << `FMP_REQ_VREF);

  // pattern store
  reg [`FMP_WRDATA_W-1:0] pattern_reg[0:`FMP_PAT_DEPTH-1];
  wire [`FMP_PAT_DEPTH*`FMP_WRDATA_W-1:0] pattern_flat;

  // indirect access
  reg ind_done_reg;
  reg ind_read_pending_reg;
  reg [`FMP_IND_DATA_W-1:0] ind_rdata_reg;

  // request arbitration
  reg [`FMP_NUM_REQ-1:0] ready_reg;
  reg [`FMP_NUM_REQ-1:0] refused_reg;
  reg grant_reg;
  reg lost_reg;

  // sequence state
  reg seq_active_reg;
  reg seq_fail_reg;
  reg seq_aborted_reg;
  reg [`FMP_REQ_W-1:0] seq_owner_reg;
  reg seq_rank_reg;
  reg [`FMP_FSP_W-1:0] seq_fsp_reg;
  reg [`FMP_OPERAND_W-1:0] seq_operand_reg;
  reg [`FMP_SEQ_LEN_W-1:0] seq_remaining_reg;
  reg [`FMP_CMD_W-1:0] rank_word_reg;
  reg [`FMP_CMD_W-1:0] operand_word_reg;
  reg [`FMP_NUM_REQ-1:0] done_reg;
  reg [`FMP_NUM_REQ-1:0] ok_reg;
  reg overrun_reg;
  reg refresh_reg;

  wire player_busy;
  wire fetch_valid;
  wire [`FMP_CMDTAB_ADDR_W-1:0] fetch_addr;
  wire [`FMP_ENTRY_W-1:0] table_rdata;
  wire push_valid;
  wire [`FMP_PAT_ADDR_W-1:0] push_pat;
  wire [`FMP_KIND_W-1:0] push_kind;
  wire push_vertical;
  wire tag_full;
  wire tags_empty;
  wire tag_fail;

  // command table port, playback first
  wire ind_idle = ~ind_done_reg & ~ind_read_pending_reg;
  wire ind_table = ind_valid & ind_idle & (ind_target == `FMP_IND_CMDTAB);
  wire ind_pattern = ind_valid & ind_idle & (ind_target == `FMP_IND_PATTERN);
  wire ind_table_go = ind_table & ~fetch_valid;
  wire table_enable = fetch_valid | ind_table_go;
  wire table_write = ind_table_go & ind_write;
  wire [`FMP_CMDTAB_ADDR_W-1:0] table_addr = fetch_valid ? fetch_addr :
      ind_index[`FMP_CMDTAB_ADDR_W-1:0];
  wire [`FMP_PAT_ADDR_W-1:0] ind_pat_index = ind_index[`FMP_PAT_ADDR_W-1:0];

  fmp_ram_sp #(
      .DEPTH (`FMP_CMDTAB_DEPTH),
      .WIDTH (`FMP_ENTRY_W),
      .ADDR_W(`FMP_CMDTAB_ADDR_W)
  ) u_cmd_table (
      .clk(clk),
      .enable(table_enable),
      .write_enable(table_write),
      .addr(table_addr),
      .write_data(ind_wdata[`FMP_ENTRY_W-1:0]),
      .read_data(table_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ind_done_reg <= 1'b0;
      ind_read_pending_reg <= 1'b0;
    end else begin
      ind_read_pending_reg <= ind_table_go & ~ind_write;
      ind_done_reg <= (ind_table_go & ind_write) | ind_pattern | ind_read_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (ind_read_pending_reg) begin
      ind_rdata_reg <= {{(`FMP_IND_DATA_W - `FMP_ENTRY_W) {1'b0}}, table_rdata};
    end else if (ind_pattern && !ind_write) begin
      ind_rdata_reg <= {{(`FMP_IND_DATA_W - `FMP_WRDATA_W) {1'b0}}, pattern_reg[ind_pat_index]};
    end
  end

  // pattern store, not reset
  always @(posedge clk) begin
    if (ind_pattern && ind_write) begin
      pattern_reg[ind_pat_index] <= ind_wdata[`FMP_WRDATA_W-1:0];
    end
  end

  assign ind_cmd_done  = ind_done_reg;
  assign ind_cmd_rdata = ind_rdata_reg;

  // request and slot fields
  wire [`FMP_SLOT_W-1:0] request_slot[0:`FMP_NUM_REQ-1];
  wire [`FMP_OPERAND_W-1:0] request_operand[0:`FMP_NUM_REQ-1];
  wire [`FMP_SEQ_LEN_W-1:0] request_len[0:`FMP_NUM_REQ-1];
  wire [`FMP_SEQ_LEN_W-1:0] slot_len[0:`FMP_NUM_SLOTS-1];
  wire [`FMP_CMDTAB_ADDR_W-1:0] slot_start[0:`FMP_NUM_SLOTS-1];

  genvar index;
  generate
    for (index = 0; index < `FMP_NUM_REQ; index = index + 1) begin : g_request
      assign request_slot[index] = seq_req_slot[index*`FMP_SLOT_W+:`FMP_SLOT_W];
      assign request_operand[index] = seq_req_operand[index*`FMP_OPERAND_W+:`FMP_OPERAND_W];
      assign request_len[index] = slot_len[request_slot[index]];
    end
    for (index = 0; index < `FMP_NUM_SLOTS; index = index + 1) begin : g_slot
      assign slot_len[index]   = cfg_slot_len[index*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W];
      assign slot_start[index] = cfg_slot_start[index*`FMP_CMDTAB_ADDR_W+:`FMP_CMDTAB_ADDR_W];
    end
    for (index = 0; index < `FMP_PAT_DEPTH; index = index + 1) begin : g_pattern
      assign pattern_flat[index*`FMP_WRDATA_W+:`FMP_WRDATA_W] = pattern_reg[index];
    end
  endgenerate

  // fixed priority by requester index, decided while idle under the grant
  reg [`FMP_REQ_W-1:0] pick;
  reg [`FMP_SLOT_W-1:0] pick_slot;
  reg [`FMP_SEQ_LEN_W-1:0] pick_len;
  reg pick_rank;
  reg [`FMP_OPERAND_W-1:0] pick_operand;
  wire pick_valid = |seq_req_valid;
  wire [`FMP_NUM_REQ-1:0] pick_onehot = seq_req_valid & (~seq_req_valid + 1'b1);

  integer req;
  always @(*) begin
    pick = {`FMP_REQ_W{1'b0}};
    pick_slot = {`FMP_SLOT_W{1'b0}};
    pick_len = LEN_ZERO;
    pick_rank = 1'b0;
    pick_operand = {`FMP_OPERAND_W{1'b0}};
    for (req = 0; req < `FMP_NUM_REQ; req = req + 1) begin
      if (pick_onehot[req]) begin
        pick = req[`FMP_REQ_W-1:0];
        pick_slot = request_slot[req];
        pick_len = request_len[req];
        pick_rank = seq_req_rank[req];
        pick_operand = request_operand[req];
      end
    end
  end

  wire [`FMP_CMDTAB_ADDR_W-1:0] pick_start = slot_start[pick_slot];

  // every request is judged against the budget beside the pick, which keeps the
  // length lookup off the priority chain. A rank 0 measurement needs room for its
  // sequence on every rank.
  wire [`FMP_NUM_REQ-1:0] request_fits;
  generate
    for (index = 0; index < `FMP_NUM_REQ; index = index + 1) begin : g_fit
      wire [`FMP_SEQ_LEN_W-1:0] length = request_len[index];
      wire all_ranks = (NUM_RANKS > 1) & ~seq_req_rank[index] & MEAS_REQ[index];
      wire [`FMP_SEQ_LEN_W:0] need = all_ranks ? {length, 1'b0} : {1'b0, length};
      assign request_fits[index] = (length != LEN_ZERO) & (need <= {1'b0, win_budget});
    end
  endgenerate

  wire pick_fits = |(pick_onehot & request_fits);

  // a request waits while the grant changes and is refused once it has been low two cycles
  wire grant_steady = grant_reg & meas_grant;
  wire grant_gone = ~grant_reg & ~meas_grant;
  wire consider = pick_valid & ~seq_active_reg & ~(|ready_reg) & ~(|refused_reg);
  wire seq_start = consider & grant_steady & pick_fits;
  wire seq_refuse = consider & (grant_gone | (grant_steady & ~pick_fits));

  // completion and abort, from registers only
  wire grant_lost = seq_active_reg & ~seq_aborted_reg & lost_reg;
  wire seq_finish = seq_active_reg & ~player_busy & tags_empty & ~grant_lost;
  wire seq_overrun = seq_active_reg & ~seq_finish & ~seq_aborted_reg &
      (seq_remaining_reg == LEN_ZERO);
  wire seq_abort = seq_overrun | grant_lost;
  wire [`FMP_NUM_REQ-1:0] owner_onehot = {{(`FMP_NUM_REQ - 1) {1'b0}}, 1'b1} << seq_owner_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= {`FMP_NUM_REQ{1'b0}};
      refused_reg <= {`FMP_NUM_REQ{1'b0}};
      grant_reg <= 1'b0;
      lost_reg <= 1'b0;
      seq_active_reg <= 1'b0;
      seq_fail_reg <= 1'b0;
      seq_aborted_reg <= 1'b0;
      seq_owner_reg <= {`FMP_REQ_W{1'b0}};
      seq_remaining_reg <= LEN_ZERO;
      done_reg <= {`FMP_NUM_REQ{1'b0}};
      ok_reg <= {`FMP_NUM_REQ{1'b0}};
      overrun_reg <= 1'b0;
    end else begin
      ready_reg <= seq_start ? pick_onehot : {`FMP_NUM_REQ{1'b0}};
      refused_reg <= seq_refuse ? pick_onehot : {`FMP_NUM_REQ{1'b0}};
      grant_reg <= meas_grant;
      lost_reg <= player_busy & (~meas_grant | win_lost);
      done_reg <= seq_finish ? owner_onehot : {`FMP_NUM_REQ{1'b0}};
      ok_reg <= (seq_finish && !seq_fail_reg && !tag_fail) ? owner_onehot : {`FMP_NUM_REQ{1'b0}};
      overrun_reg <= seq_overrun;

      if (seq_start) begin
        seq_active_reg <= 1'b1;
        seq_fail_reg <= 1'b0;
        seq_aborted_reg <= 1'b0;
        seq_owner_reg <= pick;
        seq_remaining_reg <= pick_len;
      end else begin
        if (seq_finish) begin
          seq_active_reg <= 1'b0;
        end
        if (tag_fail || seq_abort) begin
          seq_fail_reg <= 1'b1;
        end
        if (seq_abort) begin
          seq_aborted_reg <= 1'b1;
        end
        if (seq_active_reg && (seq_remaining_reg != LEN_ZERO)) begin
          seq_remaining_reg <= seq_remaining_reg - 1'b1;
        end
      end
    end
  end

  // sequence context, stable while the sequence runs
  always @(posedge clk) begin
    if (seq_start) begin
      seq_rank_reg <= (NUM_RANKS > 1) & pick_rank;
      seq_fsp_reg <= cur_fsp;
      seq_operand_reg <= pick_operand;
    end
  end

  // inserted fields, one cycle after the start and well before the first entry
  always @(posedge clk) begin
    rank_word_reg <= (seq_rank_reg ? cfg_rank1_sel : cfg_rank0_sel) & cfg_rank_mask;
    operand_word_reg <= ({{(`FMP_CMD_W - `FMP_OPERAND_W) {1'b0}}, seq_operand_reg} <<
        cfg_operand_shift) & cfg_operand_mask;
  end

  // meas_grant still shows the window in the first cycle of a lost acknowledge, so the live
  // loss shuts the port in that cycle through a path from the acknowledge input, which the
  // output delay budget allows. The port also stays shut in the cycle after a loss, while the
  // abort takes effect.
  wire port_enable = meas_grant & ~lost_reg & ~win_lost;

  fmp_seq_player #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_seq_player (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ch_en(cfg_ch_en),
      .cfg_rank_mask(cfg_rank_mask),
      .cfg_operand_mask(cfg_operand_mask),
      .port_enable(port_enable),
      .start(seq_start),
      .start_addr(pick_start),
      .abort(seq_abort),
      .rank_word(rank_word_reg),
      .operand_word(operand_word_reg),
      .pattern_flat(pattern_flat),
      .tag_full(tag_full),
      .busy(player_busy),
      .fetch_valid(fetch_valid),
      .fetch_addr(fetch_addr),
      .fetch_data(table_rdata),
      .push_valid(push_valid),
      .push_pat(push_pat),
      .push_kind(push_kind),
      .push_vertical(push_vertical),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_data(m_cmd_data),
      .m_cmd_vertical(m_cmd_vertical),
      .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
      .m_cmd_wrdata(m_cmd_wrdata)
  );

  fmp_read_tags #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_read_tags (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ch_en(cfg_ch_en),
      .cfg_read_latency(cfg_read_latency),
      .cfg_read_tolerance(cfg_read_tolerance),
      .pattern_flat(pattern_flat),
      .push_valid(push_valid),
      .push_req(seq_owner_reg),
      .push_rank(seq_rank_reg),
      .push_kind(push_kind),
      .push_fsp(seq_fsp_reg),
      .push_pat(push_pat),
      .push_vertical(push_vertical),
      .flush_all(seq_abort),
      .tag_full(tag_full),
      .tags_empty(tags_empty),
      .tag_fail(tag_fail),
      .err_rd_return(err_rd_return),
      .s_rd_valid(s_rd_valid),
      .s_rd_center(s_rd_center),
      .s_rd_early(s_rd_early),
      .s_rd_late(s_rd_late),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_vertical(ret_vertical),
      .ret_kind(ret_kind),
      .ret_fsp(ret_fsp),
      .ret_center(ret_center),
      .ret_early(ret_early),
      .ret_late(ret_late),
      .ret_expected(ret_expected)
  );

  // refresh on any channel's command monitor
  wire [NUM_CHANNELS-1:0] refresh_hit;
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_monitor
      assign refresh_hit[ch] = s_mon_valid[ch] &
          ~(|((s_mon_data[ch*`FMP_CMD_W+:`FMP_CMD_W] ^ cfg_refresh_match) & cfg_refresh_mask));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_reg <= 1'b0;
    end else begin
      refresh_reg <= (|refresh_hit) & (|cfg_refresh_mask);
    end
  end

  assign inj_busy = seq_active_reg;
  assign refresh_seen = refresh_reg;
  assign seq_req_ready = ready_reg;
  assign seq_refused = refused_reg;
  assign seq_done = done_reg;
  assign seq_ok = ok_reg;
  assign err_seq_overrun = overrun_reg;

endmodule
