`include "fmp_defs.vh"

module fmp_train_seq #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [23:0] cfg_train_range,
    input wire [23:0] cfg_train_vref,
    input wire [`FMP_TRAIN_PROG_W-1:0] cfg_train_program,
    input wire [`FMP_MAX_LANES-1:0] cfg_train_lanes,
    input wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,
    input wire train_start,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire init_window,
    input wire init_start,

    // window
    output wire train_req,
    input wire train_go,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire train_end,
    output wire train_busy,
    output wire train_drain_busy,
    output wire train_wake,

    // sequence requests
    output wire seq_req_valid,
    output wire [`FMP_SLOT_W-1:0] seq_req_slot,
    output wire seq_req_rank,
    output wire [`FMP_OPERAND_W-1:0] seq_req_operand,
    input wire seq_req_ready,
    input wire seq_done,
    input wire seq_ok,
    input wire seq_refused,

    // routed read returns
    input wire [NUM_CHANNELS-1:0] ret_valid,
    input wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    input wire [NUM_CHANNELS-1:0] ret_rank,
    input wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected,

    // saved words
    output wire train_rd_valid,
    output wire [`FMP_LANE_W-1:0] train_rd_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] train_rd_group,
    input wire train_rd_done,
    input wire [`FMP_GROUP_W-1:0] train_rd_data,

    // sweep beats
    output wire train_beat_valid,
    output wire [`FMP_LANE_W-1:0] train_beat_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] train_beat_group,
    output wire [`FMP_GROUP_W-1:0] train_beat_data,

    // result and restore writes
    output wire train_wr_valid,
    input wire train_wr_ready,
    output wire [`FMP_FSP_W-1:0] train_wr_fsp,
    output wire [`FMP_LANE_W-1:0] train_wr_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] train_wr_group,
    output wire [`FMP_GROUP_W-1:0] train_wr_data,
    output wire train_wr_dirty,

    // results store, indirect target 4
    input wire ind_valid,
    input wire ind_write,
    input wire [`FMP_IND_TARGET_W-1:0] ind_target,
    input wire [`FMP_IND_INDEX_W-1:0] ind_index,
    output wire ind_train_done,
    output wire [`FMP_IND_DATA_W-1:0] ind_train_rdata,

    // errors
    output wire err_train,
    output wire [`FMP_MAX_LANES-1:0] train_err_set
);

endmodule
