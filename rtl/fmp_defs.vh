`ifndef FMP_DEFS_VH
`define FMP_DEFS_VH

// build selection
`ifdef FMP_BUILD_SMALL
`define FMP_DEFAULT_CHANNELS 1
`define FMP_DEFAULT_RANKS 1
`define FMP_DEFAULT_FSP 2
`else
`define FMP_DEFAULT_CHANNELS 4
`define FMP_DEFAULT_RANKS 2
`define FMP_DEFAULT_FSP 4
`endif

// upper bounds of the parameters
`define FMP_MAX_CHANNELS 4
`define FMP_MAX_RANKS 2
`define FMP_MAX_FSP 4
`define FMP_MAX_LANES 16

// index widths, fixed in both builds
`define FMP_CH_W 2
`define FMP_RANK_W 1
`define FMP_BYTE_W 1
`define FMP_FSP_W 2
`define FMP_LANE_W 4
`define FMP_GROUP_SEL_W 2
`define FMP_BYTES_PER_CH 2

// codes and groups
`define FMP_CODE_W 8
`define FMP_CODE_MAX 8'd255
`define FMP_CODES_PER_GROUP 9
`define FMP_GROUP_W 72
`define FMP_NUM_GROUPS 3
`define FMP_GROUP_RD 2'd0
`define FMP_GROUP_WR 2'd1
`define FMP_GROUP_BYTE 2'd2
// command/address group: one word per channel and set point, named at every
// internal port by the channel's rank 0 byte 0 lane and group 3
`define FMP_GROUP_CA 2'd3
// groups that a training program can guard: RD, WR, BYTE and CA
`define FMP_GUARD_W 4

// codes of the CA group
`define FMP_CA_BITS 7
`define FMP_CA_CS0 7
`define FMP_CA_CS1 8

// update units: the lanes, then one CA unit per channel
`define FMP_MAX_UNITS 20
`define FMP_UNIT_W 5

// code slots of the BYTE group
`define FMP_BYTE_RDQS 0
`define FMP_BYTE_RGATE_COARSE 1
`define FMP_BYTE_RGATE_FINE 2
`define FMP_BYTE_WRLVL 3
`define FMP_BYTE_WDQ 4
`define FMP_BYTE_RD_VREF 5
`define FMP_BYTE_EDGE_OFFSET 6
`define FMP_BYTE_VREF_OFFSET 7
`define FMP_BYTE_SPARE 8

// delta updates: one signed step per code
`define FMP_DELTA_W 4
`define FMP_DELTA_VEC_W 36
`define FMP_SRC_W 3
`define FMP_SRC_RDC 3'd0
`define FMP_SRC_OSC 3'd1
`define FMP_SRC_TRAIN 3'd2
`define FMP_SRC_APB 3'd3
`define FMP_SRC_VREF 3'd4

// ages and timers
`define FMP_AGE_W 13
`define FMP_AGE_SAT 13'h1fff
`define FMP_TIMER_W 16
`define FMP_BUDGET_W 16
`define FMP_PACE_W 24
`define FMP_INTERVAL_EXP_W 5

// interface owner
`define FMP_OWNER_W 3
`define FMP_OWNER_NONE 3'd0
`define FMP_OWNER_CTRLUPD 3'd1
`define FMP_OWNER_PHYUPD 3'd2
`define FMP_OWNER_PHYMSTR 3'd3
`define FMP_OWNER_LOWPOWER 3'd4
`define FMP_OWNER_FREQ 3'd5

// dfi
`define FMP_PHYUPD_TYPE_W 2
`define FMP_WAKEUP_W 4
`define FMP_FREQ_W 5
`define FMP_NUM_FREQ 32

// apply stream: beats of start-up and drain added to each lane's budget
`define FMP_APPLY_DRAIN 4
// cycles from the release of a window to its request falling
`define FMP_RELEASE_MARGIN 4

// command path
`define FMP_CMD_W 64
`define FMP_READ_BEATS 4
`define FMP_BEAT_W 18
`define FMP_RD_W 72
`define FMP_WRDATA_W 72
`define FMP_CMDTAB_DEPTH 256
`define FMP_CMDTAB_ADDR_W 8
`define FMP_PAT_DEPTH 16
`define FMP_PAT_ADDR_W 4
`define FMP_NUM_SLOTS 16
`define FMP_SLOT_W 4
`define FMP_SEQ_LEN_W 16
`define FMP_READ_LAT_W 8
`define FMP_READ_TOL_W 4
`define FMP_TAG_DEPTH 16
`define FMP_OPERAND_W 16

// command table entry
`define FMP_ENTRY_W 84
`define FMP_ENTRY_CMD_LSB 0
`define FMP_ENTRY_WAIT_LSB 64
`define FMP_ENTRY_WAIT_W 8
`define FMP_ENTRY_LAST 72
`define FMP_ENTRY_WRITE 73
`define FMP_ENTRY_CAPTURE 74
`define FMP_ENTRY_PAT_LSB 75
`define FMP_ENTRY_RANK_INS 79
`define FMP_ENTRY_OPERAND_INS 80
`define FMP_ENTRY_KIND_LSB 81
`define FMP_ENTRY_VERTICAL 83
`define FMP_KIND_W 2
`define FMP_KIND_PATTERN 2'd0
`define FMP_KIND_MODE_REG 2'd1
`define FMP_KIND_OSC_COUNT 2'd2

// sequence slots
`define FMP_SLOT_RDC_READ 4'd0
`define FMP_SLOT_OSC_START 4'd1
`define FMP_SLOT_OSC_READ 4'd2
`define FMP_SLOT_TRAIN_WRLVL 4'd3
`define FMP_SLOT_TRAIN_RGATE 4'd4
`define FMP_SLOT_TRAIN_READ 4'd5
`define FMP_SLOT_TRAIN_WRITE 4'd6
`define FMP_SLOT_VREF_WRITE 4'd7
`define FMP_SLOT_VREF_READ 4'd8
`define FMP_SLOT_VREF_TRACK 4'd9
`define FMP_SLOT_CA_ENTER 4'd10
`define FMP_SLOT_CA_PATTERN 4'd11
`define FMP_SLOT_CA_EXIT 4'd12

// sequence requesters
`define FMP_NUM_REQ 4
`define FMP_REQ_W 2
`define FMP_REQ_RDC 2'd0
`define FMP_REQ_OSC 2'd1
`define FMP_REQ_TRAIN 2'd2
`define FMP_REQ_VREF 2'd3

// read-center tracker
`define FMP_VOTE_W 8
`define FMP_VOTE_SUM_W 16

// read VREF tracker
`define FMP_VREF_CODE `FMP_BYTE_RD_VREF
`define FMP_VREF_STAGE_W 12
`define FMP_VREF_ACC_W 8

// indirect access targets
`define FMP_IND_TARGET_W 4
`define FMP_IND_CMDTAB 4'd0
`define FMP_IND_PATTERN 4'd1
`define FMP_IND_CODE_PENDING 4'd2
`define FMP_IND_CODE_ACTIVE 4'd3
`define FMP_IND_RESULTS 4'd4
`define FMP_IND_INDEX_W 12
`define FMP_IND_DATA_W 96

// error status bits
`define FMP_ERR_W 18
`define FMP_ERR_PHYUPD_TIMEOUT 0
`define FMP_ERR_PHYMSTR_TIMEOUT 1
`define FMP_ERR_LATENCY 2
`define FMP_ERR_SATURATION 3
`define FMP_ERR_RD_RETURN 4
`define FMP_ERR_SEQ_OVERRUN 5
`define FMP_ERR_PROTOCOL 6
`define FMP_ERR_FREQ_UNMAPPED 7
`define FMP_ERR_FSP_INVALID 8
`define FMP_ERR_MEAS_TIMEOUT 9
`define FMP_ERR_DELTA_STALE 10
`define FMP_ERR_TRAIN 11
`define FMP_ERR_LP_PROTOCOL 12
`define FMP_ERR_CTRLUPD 13
`define FMP_ERR_TRAIN_WAIT 14
`define FMP_ERR_RETRAIN 15
`define FMP_ERR_RETRAIN_LATE 16
`define FMP_ERR_CONFIG 17

// training programs
`define FMP_TRAIN_PROG_W 3
`define FMP_TRAIN_WRLVL 3'd0
`define FMP_TRAIN_RGATE 3'd1
`define FMP_TRAIN_READ_2D 3'd2
`define FMP_TRAIN_WRITE_2D 3'd3
`define FMP_TRAIN_DESKEW 3'd4
`define FMP_TRAIN_CA 3'd5

// training results store
`define FMP_RESULT_LEFT 2'd0
`define FMP_RESULT_RIGHT 2'd1
`define FMP_RESULT_VREF 2'd2

// ctrlupd engine and window fit
// cycles from a claim to its acknowledge at the port
`define FMP_CTRLUPD_ACK_LAG 2
// cycles from the acknowledge decision to a batch's first beat
`define FMP_CTRLUPD_BATCH_LAG 7
// cycles from the acknowledge decision to a tracker's sequence decision, two of them spare
`define FMP_CTRLUPD_MEAS_LAG 12

// low-power and frequency-change controller states
`define FMP_FREQ_STATE_W 4
`define FMP_FREQ_INIT 4'd0
`define FMP_FREQ_IDLE 4'd1
`define FMP_FREQ_DEFER 4'd2
`define FMP_FREQ_REFUSE 4'd3
`define FMP_FREQ_CLAIM 4'd4
`define FMP_FREQ_DRAIN 4'd5
`define FMP_FREQ_SWITCH 4'd6
`define FMP_FREQ_STREAM 4'd7
`define FMP_FREQ_END 4'd8

// oscillator tracker
`define FMP_OSC_COUNT_W 16
`define FMP_OSC_SCALE_W 32
`define FMP_OSC_DELAY_W 16
`define FMP_OSC_REF_W 9
`define FMP_OSC_COUNT_LO_LSB 0
`define FMP_OSC_COUNT_HI_LSB 9
`define FMP_OSC_CODE `FMP_BYTE_WDQ

// training sequencer microcode
`define FMP_UC_ADDR_W 7
`define FMP_UC_W 35
`define FMP_UC_OP_LSB 0
`define FMP_UC_OP_W 4
`define FMP_UC_GROUP_LSB 4
`define FMP_UC_MASK_LSB 6
`define FMP_UC_SRC_LSB 15
`define FMP_UC_SRC_W 2
`define FMP_UC_SLOT_LSB 17
`define FMP_UC_MODE_LSB 21
`define FMP_UC_MODE_W 2
`define FMP_UC_OPND_LSB 23
`define FMP_UC_OPND_W 2
`define FMP_UC_RESTORE 25
`define FMP_UC_WINDOWED 26
`define FMP_UC_ABORTABLE 27
`define FMP_UC_TARGET_LSB 28

// microcode operations
`define FMP_UOP_SAVE 4'd0
`define FMP_UOP_FIT 4'd1
`define FMP_UOP_VSTART 4'd2
`define FMP_UOP_DSTART 4'd3
`define FMP_UOP_BEAT 4'd4
`define FMP_UOP_PLAY 4'd5
`define FMP_UOP_FOLD 4'd6
`define FMP_UOP_PICK 4'd7
`define FMP_UOP_ENDWIN 4'd8
`define FMP_UOP_WRITE 4'd9
`define FMP_UOP_STORE 4'd10
`define FMP_UOP_DONE 4'd11

// code values of a beat or write
`define FMP_USRC_POINT 2'd0
`define FMP_USRC_VREF 2'd1
`define FMP_USRC_CENTER 2'd2
`define FMP_USRC_CHOSEN 2'd3

// capture of PLAY, fold of FOLD, choice of PICK, points of VSTART, VREF field of STORE
`define FMP_UMODE_NONE 2'd0
`define FMP_UMODE_COMPARE 2'd1
`define FMP_UMODE_MODE_REG 2'd2
`define FMP_UMODE_BIT 2'd0
`define FMP_UMODE_LANE 2'd1
`define FMP_UMODE_SINGLE 2'd0
`define FMP_UMODE_RANK 2'd2
`define FMP_UMODE_SWEEP 2'd1

// operand of PLAY
`define FMP_UOPND_ZERO 2'd0
`define FMP_UOPND_VREF 2'd1
`define FMP_UOPND_RESTORE 2'd2

// cost of a program beyond declared lengths and beats
`define FMP_TRAIN_SEQ_COST 3
`define FMP_TRAIN_POINT_COST 8
`define FMP_COST_W 40

// results word 2
`define FMP_RESULT_PROG_LSB 8
`define FMP_RESULT_FAIL 16
`define FMP_RESULT_VREF_UNKNOWN 17
`define FMP_RESULT_CA_UNKNOWN 18

// command/address drift tracking and the retrain scheduler
// filtered oscillator delay in whole taps, (F + 128) >> 8 of the Q8.8 state
`define FMP_OSC_TAPS_W 9
// drift of a channel from its CA reference, signed taps, saturating
`define FMP_CA_DRIFT_W 10
`define FMP_STRIKE_W 4
`define FMP_BACKOFF_W 16
`define FMP_RETRAIN_AGE_W 24
// cycles of the phymstr handshake left out of a retrain's raise limit:
// AGE_HARD - T_PHYMSTR_RESP - FMP_PHYMSTR_HANDSHAKE
`define FMP_PHYMSTR_HANDSHAKE 8

// ctrlupd release bound: cycles the controller has to drop dfi_ctrlupd_req,
// counted from the first cycle with the acknowledge low
`define FMP_CTRLUPD_DROP_WAIT 16

`endif
