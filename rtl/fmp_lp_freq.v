`include "fmp_defs.vh"

module fmp_lp_freq #(
    parameter NUM_FSP   = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_init_done,
    input wire [`FMP_FSP_W-1:0] cfg_boot_fsp,
    input wire cfg_rdc_en,
    input wire cfg_osc_en,
    input wire cfg_vref_en,
    input wire [`FMP_TIMER_W-1:0] cfg_tlp_resp,
    // dfi_init_complete falls in cycle 2 or right after the close of a
    // window, the earliest legal cycles, so these limits bound nothing here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`FMP_TIMER_W-1:0] cfg_tinit_start,
    input wire [`FMP_TIMER_W-1:0] cfg_tinit_complete,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_TIMER_W-1:0] cfg_lp_drain,
    input wire [16*`FMP_TIMER_W-1:0] cfg_tlp_wakeup,
    input wire [2*`FMP_NUM_FREQ-1:0] cfg_freq_map,
    input wire [`FMP_NUM_FREQ-1:0] cfg_freq_valid,

    // dfi
    input wire dfi_lp_ctrl_req,
    input wire [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup,
    output wire dfi_lp_ctrl_ack,
    input wire dfi_lp_data_req,
    input wire [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup,
    output wire dfi_lp_data_ack,
    input wire dfi_init_start,
    input wire [`FMP_FREQ_W-1:0] dfi_frequency,
    output wire dfi_init_complete,
    input wire dfi_ctrlupd_req,
    input wire dfi_ctrlupd_ack,
    input wire dfi_phyupd_req,
    input wire dfi_phyupd_ack,
    input wire dfi_phymstr_req,
    input wire dfi_phymstr_ack,

    // phy handshakes
    input wire phyupd_ack_stale,
    input wire phymstr_ack_stale,

    // arbiter
    input wire [`FMP_OWNER_W-1:0] owner,
    input wire ctrlupd_claim,
    input wire hard_age,
    output wire lp_claim,
    output wire lp_win_open,
    output wire lp_win_lost,
    output wire [`FMP_TIMER_W-1:0] lp_remaining,
    output wire freq_claim,
    output wire init_window,
    output wire lowpower_active,

    // code file
    output wire [`FMP_FSP_W-1:0] cur_fsp,
    output wire fsp_reload,
    input wire [NUM_FSP-1:0] fsp_valid,
    input wire [NUM_LANES-1:0] lane_dirty,
    input wire [NUM_LANES-1:0] lane_inflight,
    input wire [NUM_LANES-1:0] lane_served,
    input wire ca_dirty_any,
    input wire ca_inflight_any,
    input wire apply_busy,
    input wire delta_busy,
    input wire delta_resp_valid,
    input wire [`FMP_SRC_W-1:0] delta_resp_source,
    input wire word_set_valid,
    input wire [`FMP_LANE_W-1:0] word_set_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] word_set_group,

    // training set-point switch
    input wire fsp_switch_go,
    input wire [`FMP_FSP_W-1:0] fsp_switch_fsp,
    output wire fsp_switch_busy,

    // trackers and sequencer
    output wire meas_discard,
    input wire rdc_due,
    input wire rdc_meas_go,
    input wire rdc_busy,
    input wire rdc_drain_busy,
    input wire osc_due,
    input wire osc_meas_go,
    input wire osc_busy,
    input wire osc_drain_busy,
    input wire vref_due,
    input wire vref_meas_go,
    input wire vref_busy,
    input wire vref_drain_busy,
    input wire train_busy,
    input wire train_wake,
    input wire train_start,
    input wire train_drain_busy,
    output wire rdc_clk_en,
    output wire osc_clk_en,
    output wire seq_clk_en,
    output wire vref_clk_en,
    output wire [NUM_LANES-1:0] rdc_lane_served,
    output wire rdc_fsp_change,
    output wire osc_word_set_valid,
    output wire [`FMP_LANE_W-1:0] osc_word_set_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] osc_word_set_group,
    output wire seq_train_start,
    output wire train_start_held,

    // errors
    output wire err_lp_protocol,
    output wire err_freq_unmapped,
    output wire err_fsp_invalid
);

  localparam [`FMP_FSP_W:0] FSP_COUNT = NUM_FSP;

  wire lp_grant = (owner == `FMP_OWNER_LOWPOWER);
  wire freq_grant = (owner == `FMP_OWNER_FREQ);
  wire stream_idle = ~apply_busy & ~(|lane_inflight) & ~ca_inflight_any;
  wire stream_done = stream_idle & ~(|lane_dirty) & ~ca_dirty_any;
  wire drains_idle = ~rdc_drain_busy & ~osc_drain_busy & ~vref_drain_busy & ~train_drain_busy;

  // frequency states
  reg [`FMP_FREQ_STATE_W-1:0] state_reg;
  reg [`FMP_FREQ_STATE_W-1:0] state_next;

  // low-power handshakes
  wire freq_quiet = (state_reg == `FMP_FREQ_IDLE) | (state_reg == `FMP_FREQ_END);
  // an acknowledge left high after its handshake ended at the bound holds off nothing
  wire phyupd_ack_live = dfi_phyupd_ack & ~phyupd_ack_stale;
  wire phymstr_ack_live = dfi_phymstr_ack & ~phymstr_ack_stale;
  wire lp_eligible;
  wire lp_tail_ok;

  // a CA unit is never served in a residency, so a dirty one refuses low
  // power as the hard age does
  wire lp_refused = hard_age | ca_dirty_any;

  fmp_lp_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .owner(owner),
      .ctrlupd_claim(ctrlupd_claim),
      .hard_age(lp_refused),
      .freq_quiet(freq_quiet),
      .dfi_init_start(dfi_init_start),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_phymstr_req(dfi_phymstr_req),
      .dfi_phymstr_ack(dfi_phymstr_ack),
      .phyupd_ack_stale(phyupd_ack_stale),
      .phymstr_ack_stale(phymstr_ack_stale),
      .eligible(lp_eligible),
      .tail_ok(lp_tail_ok)
  );

  wire ctrl_take;
  wire ctrl_holding;
  wire ctrl_exiting;
  wire [`FMP_TIMER_W-1:0] ctrl_wake_cycles;
  wire ctrl_settled;
  wire data_settled;
  wire [`FMP_TIMER_W-1:0] ctrl_ack_cycles;
  wire ctrl_proto_err;
  wire data_take;
  wire data_holding;
  wire data_exiting;
  wire [`FMP_TIMER_W-1:0] data_wake_cycles;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the command path counts its drain time
  wire [`FMP_TIMER_W-1:0] data_ack_cycles;
  /* verilator lint_on UNUSEDSIGNAL */
  wire data_proto_err;
  wire ctrl_release_ok;
  wire data_release_ok;

  fmp_lp_handshake u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tlp_resp(cfg_tlp_resp),
      .cfg_tlp_wakeup(cfg_tlp_wakeup),
      .req(dfi_lp_ctrl_req),
      .wakeup(dfi_lp_ctrl_wakeup),
      .ack(dfi_lp_ctrl_ack),
      .eligible(lp_eligible),
      .tail_ok(lp_tail_ok),
      .release_ok(ctrl_release_ok),
      .take(ctrl_take),
      .holding(ctrl_holding),
      .exiting(ctrl_exiting),
      .settled(ctrl_settled),
      .wake_cycles(ctrl_wake_cycles),
      .ack_cycles(ctrl_ack_cycles),
      .proto_err(ctrl_proto_err)
  );

  fmp_lp_handshake u_data (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tlp_resp(cfg_tlp_resp),
      .cfg_tlp_wakeup(cfg_tlp_wakeup),
      .req(dfi_lp_data_req),
      .wakeup(dfi_lp_data_wakeup),
      .ack(dfi_lp_data_ack),
      .eligible(lp_eligible),
      .tail_ok(lp_tail_ok),
      .release_ok(data_release_ok),
      .take(data_take),
      .holding(data_holding),
      .exiting(data_exiting),
      .settled(data_settled),
      .wake_cycles(data_wake_cycles),
      .ack_cycles(data_ack_cycles),
      .proto_err(data_proto_err)
  );

  // residency window from the first acknowledge, with a budget once the data
  // path is idle; a released request closes it unless the other covers it
  wire lp_acked = dfi_lp_ctrl_ack | dfi_lp_data_ack;
  wire ctrl_drained = ctrl_holding & (ctrl_ack_cycles >= cfg_lp_drain);
  wire data_idle = ctrl_drained | data_holding;
  wire ctrl_close = ctrl_exiting & ~data_holding;
  wire data_close = data_exiting & ~ctrl_drained;

  // a released acknowledge waits for the lane in progress unless the other
  // request keeps the residency
  assign ctrl_release_ok = stream_idle | data_holding;
  assign data_release_ok = stream_idle | ctrl_drained;

  assign lp_claim = lp_acked | ctrl_take | data_take;
  assign lp_win_open = lp_grant & (ctrl_holding | data_holding) & ~ctrl_close & ~data_close;
  // a lane whose first beat is not yet out when the window closes goes back to dirty
  assign lp_win_lost = lp_grant & (ctrl_close | data_close);
  // a lane started now must finish inside the shorter wakeup time; a
  // register of registered wakeup times, so that the arbiter's budget
  // arithmetic starts at a flop
  wire ctrl_budget = ctrl_holding & ctrl_settled;
  wire data_budget = data_holding & data_settled;
  reg [`FMP_TIMER_W-1:0] remaining_reg;

  always @(posedge clk) begin
    if (!rst_n || !data_idle) begin
      remaining_reg <= {`FMP_TIMER_W{1'b0}};
    end else if (ctrl_budget && (!data_budget || ctrl_wake_cycles < data_wake_cycles)) begin
      remaining_reg <= ctrl_wake_cycles;
    end else if (data_budget) begin
      remaining_reg <= data_wake_cycles;
    end else begin
      remaining_reg <= {`FMP_TIMER_W{1'b0}};
    end
  end

  assign lp_remaining = remaining_reg;
  assign lowpower_active = lp_grant;

  // frequency mapping
  wire freq_valid = cfg_freq_valid[dfi_frequency];
  wire [`FMP_FSP_W-1:0] freq_fsp = cfg_freq_map[dfi_frequency*2+:2];
  wire freq_exists = ({1'b0, freq_fsp} < FSP_COUNT);
  wire freq_unmapped = ~freq_valid | ~freq_exists;
  reg freq_record_ok;
  integer f;

  always @(*) begin
    freq_record_ok = 1'b0;
    for (f = 0; f < NUM_FSP; f = f + 1) begin
      if (freq_fsp == f[`FMP_FSP_W-1:0]) begin
        freq_record_ok = fsp_valid[f];
      end
    end
  end

  wire ctrlupd_open = dfi_ctrlupd_req & dfi_ctrlupd_ack;
  wire window_open = (dfi_phyupd_req & dfi_phyupd_ack) | (dfi_phymstr_req & dfi_phymstr_ack) | ctrlupd_open;
  wire window_live = dfi_phyupd_req | phyupd_ack_live | dfi_phymstr_req | phymstr_ack_live | ctrlupd_open;

  reg [`FMP_FSP_W-1:0] target_reg;
  reg [`FMP_FSP_W-1:0] target_next;
  reg [`FMP_FSP_W-1:0] cur_fsp_reg;
  reg switched_reg;
  reg switch_reg;
  reg switch_next;
  reg init_window_reg;
  reg init_window_next;
  reg complete_reg;
  reg complete_next;
  reg claim_reg;
  reg claim_next;
  reg [1:0] count_reg;
  reg [1:0] count_next;
  reg discard_now;
  reg take_change;
  reg claim_now;
  reg lp_error_now;
  reg unmapped_now;
  reg invalid_now;

  always @(*) begin
    state_next = state_reg;
    target_next = target_reg;
    switch_next = switch_reg;
    init_window_next = init_window_reg;
    complete_next = complete_reg;
    claim_next = claim_reg;
    count_next = (count_reg == 2'd0) ? 2'd0 : count_reg - 2'd1;
    discard_now = 1'b0;
    take_change = 1'b0;
    claim_now = 1'b0;
    lp_error_now = 1'b0;
    unmapped_now = 1'b0;
    invalid_now = 1'b0;

    case (state_reg)
      `FMP_FREQ_INIT: begin
        if (fsp_switch_go) begin
          target_next = fsp_switch_fsp;
          switch_next = 1'b1;
          claim_next = 1'b1;
          init_window_next = 1'b0;
          state_next = `FMP_FREQ_CLAIM;
        end else if (cfg_init_done && stream_done) begin
          init_window_next = 1'b0;
          if (!dfi_init_start) begin
            complete_next = 1'b1;
            state_next = `FMP_FREQ_IDLE;
          end else if (freq_unmapped || !freq_record_ok) begin
            // a refused change held off by initialization ends it once
            // dfi_init_start falls
            unmapped_now = freq_unmapped;
            invalid_now  = ~freq_unmapped;
            claim_next   = 1'b1;
            state_next   = `FMP_FREQ_REFUSE;
          end else begin
            target_next = freq_fsp;
            switch_next = 1'b0;
            claim_next  = 1'b1;
            state_next  = `FMP_FREQ_CLAIM;
          end
        end
      end

      `FMP_FREQ_IDLE: begin
        if (dfi_init_start && lp_acked) begin
          lp_error_now = 1'b1;
          state_next   = `FMP_FREQ_DEFER;
        end else if (dfi_init_start) begin
          take_change = 1'b1;
        end
      end

      // behind low power the change starts once both handshakes are idle
      `FMP_FREQ_DEFER: begin
        if (!dfi_init_start) begin
          state_next = `FMP_FREQ_IDLE;
        end else if (!lp_acked && !dfi_lp_ctrl_req && !dfi_lp_data_req) begin
          take_change = 1'b1;
        end
      end

      `FMP_FREQ_REFUSE: begin
        if (!dfi_init_start) begin
          claim_next = 1'b0;
          complete_next = 1'b1;
          state_next = `FMP_FREQ_IDLE;
        end
      end

      // an open window is closed first and tinit_start counts from its end
      `FMP_FREQ_CLAIM: begin
        complete_next = complete_reg & window_live;
        if (freq_grant) begin
          complete_next = 1'b0;
          state_next = `FMP_FREQ_DRAIN;
        end
      end

      // deltas still queued in the code file land in the old set point first
      `FMP_FREQ_DRAIN: begin
        if (drains_idle && stream_idle && !delta_busy) begin
          discard_now = 1'b1;
          count_next  = 2'd1;
          state_next  = `FMP_FREQ_SWITCH;
        end
      end

      // the code file marks the new record dirty two cycles after cur_fsp
      `FMP_FREQ_SWITCH: begin
        if (count_reg == 2'd0) begin
          init_window_next = 1'b1;
          state_next = `FMP_FREQ_STREAM;
        end
      end

      `FMP_FREQ_STREAM: begin
        if (stream_done && switch_reg) begin
          claim_next  = 1'b0;
          switch_next = 1'b0;
          state_next  = `FMP_FREQ_INIT;
        end else if (stream_done && !dfi_init_start) begin
          claim_next = 1'b0;
          init_window_next = 1'b0;
          state_next = `FMP_FREQ_END;
        end
      end

      // dfi_init_complete rises in the cycle the owner leaves FREQ
      `FMP_FREQ_END: begin
        if (!freq_grant) begin
          complete_next = 1'b1;
          state_next = `FMP_FREQ_IDLE;
        end
      end

      default: begin
        state_next = `FMP_FREQ_IDLE;
      end
    endcase

    // a change is refused, or claimed with dfi_init_complete falling in the
    // next cycle unless a window has to be closed or a PHY request withdrawn first
    if (take_change) begin
      lp_error_now = window_open;
      claim_now = 1'b1;
      claim_next = 1'b1;
      if (freq_unmapped || !freq_record_ok) begin
        unmapped_now = freq_unmapped;
        invalid_now  = ~freq_unmapped;
        state_next   = `FMP_FREQ_REFUSE;
      end else begin
        target_next = freq_fsp;
        switch_next = 1'b0;
        complete_next = window_open | dfi_phyupd_req | dfi_phymstr_req;
        state_next = `FMP_FREQ_CLAIM;
      end
    end

    // a second GO restarts the switch with the new target
    if (switch_reg && fsp_switch_go && (state_reg != `FMP_FREQ_INIT)) begin
      target_next = fsp_switch_fsp;
      init_window_next = 1'b0;
      discard_now = 1'b0;
      state_next = `FMP_FREQ_DRAIN;
    end
  end

  reg meas_discard_reg;
  reg reload_reg;
  reg lp_error_reg;
  reg unmapped_reg;
  reg invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= `FMP_FREQ_INIT;
      target_reg <= {`FMP_FSP_W{1'b0}};
      cur_fsp_reg <= {`FMP_FSP_W{1'b0}};
      switched_reg <= 1'b0;
      switch_reg <= 1'b0;
      init_window_reg <= 1'b1;
      complete_reg <= 1'b0;
      claim_reg <= 1'b0;
      count_reg <= 2'd0;
      meas_discard_reg <= 1'b0;
      reload_reg <= 1'b0;
      lp_error_reg <= 1'b0;
      unmapped_reg <= 1'b0;
      invalid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      target_reg <= target_next;
      switch_reg <= switch_next;
      init_window_reg <= init_window_next;
      complete_reg <= complete_next;
      claim_reg <= claim_next;
      count_reg <= count_next;
      meas_discard_reg <= discard_now;
      // a target already current is streamed whole as well
      reload_reg <= discard_now & (target_reg == cur_fsp_reg);
      lp_error_reg <= lp_error_now | ctrl_proto_err | data_proto_err;
      unmapped_reg <= unmapped_now;
      invalid_reg <= invalid_now;

      // the boot set point is current from reset until INIT_DONE or the first
      // switch, and a set point the build lacks is never taken
      if (discard_now) begin
        cur_fsp_reg  <= target_reg;
        switched_reg <= 1'b1;
      end else if (!switched_reg && !cfg_init_done && (state_reg == `FMP_FREQ_INIT) &&
                   ({1'b0, cfg_boot_fsp} < FSP_COUNT)) begin
        cur_fsp_reg <= cfg_boot_fsp;
      end
    end
  end

  assign dfi_init_complete = complete_reg | ((state_reg == `FMP_FREQ_END) & ~freq_grant);
  assign freq_claim = claim_reg | claim_now;
  assign init_window = init_window_reg;
  assign cur_fsp = cur_fsp_reg;
  assign fsp_reload = reload_reg;
  assign meas_discard = meas_discard_reg;
  assign fsp_switch_busy = switch_reg;
  assign err_lp_protocol = lp_error_reg;
  assign err_freq_unmapped = unmapped_reg;
  assign err_fsp_invalid = invalid_reg;

  // clock enables of the trackers and the sequencer
  fmp_lp_clock_enables #(
      .NUM_LANES(NUM_LANES)
  ) u_clock_enables (
      .clk(clk),
      .rst_n(rst_n),
      .lowpower_active(lp_grant),
      .meas_discard(meas_discard_reg),
      .cur_fsp(cur_fsp_reg),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .lane_served(lane_served),
      .word_set_valid(word_set_valid),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .cfg_rdc_en(cfg_rdc_en),
      .rdc_due(rdc_due),
      .rdc_meas_go(rdc_meas_go),
      .rdc_busy(rdc_busy),
      .rdc_drain_busy(rdc_drain_busy),
      .cfg_osc_en(cfg_osc_en),
      .osc_due(osc_due),
      .osc_meas_go(osc_meas_go),
      .osc_busy(osc_busy),
      .osc_drain_busy(osc_drain_busy),
      .cfg_vref_en(cfg_vref_en),
      .vref_due(vref_due),
      .vref_meas_go(vref_meas_go),
      .vref_busy(vref_busy),
      .vref_drain_busy(vref_drain_busy),
      .train_busy(train_busy),
      .train_wake(train_wake),
      .train_start(train_start),
      .train_drain_busy(train_drain_busy),
      .rdc_clk_en(rdc_clk_en),
      .osc_clk_en(osc_clk_en),
      .seq_clk_en(seq_clk_en),
      .vref_clk_en(vref_clk_en),
      .rdc_lane_served(rdc_lane_served),
      .rdc_fsp_change(rdc_fsp_change),
      .osc_word_set_valid(osc_word_set_valid),
      .osc_word_set_lane(osc_word_set_lane),
      .osc_word_set_group(osc_word_set_group),
      .seq_train_start(seq_train_start),
      .train_start_held(train_start_held)
  );

endmodule
