`include "fmp_defs.vh"

module fmp_tb_invariants #(
  parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
  parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
  input wire clk,
  input wire rst_n,

  input wire s_apb_psel,
  input wire s_apb_penable,
  input wire s_apb_pwrite,
  input wire s_apb_pready,
  input wire s_apb_pslverr,
  input wire [31:0] s_apb_prdata,
  input wire irq,

  input wire dfi_phyupd_req,
  input wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type,
  input wire dfi_phyupd_ack,
  input wire dfi_ctrlupd_req,
  input wire dfi_ctrlupd_ack,
  input wire dfi_phymstr_req,
  input wire dfi_phymstr_ack,
  input wire dfi_lp_ctrl_req,
  input wire [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup,
  input wire dfi_lp_ctrl_ack,
  input wire dfi_lp_data_req,
  input wire [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup,
  input wire dfi_lp_data_ack,
  input wire dfi_init_start,
  input wire dfi_init_complete,

  input wire m_code_valid,
  input wire [`FMP_CH_W-1:0] m_code_channel,
  input wire [`FMP_RANK_W-1:0] m_code_rank,
  input wire [`FMP_BYTE_W-1:0] m_code_byte,
  input wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
  input wire [`FMP_GROUP_W-1:0] m_code_data,
  input wire [NUM_CHANNELS-1:0] m_cmd_valid,
  input wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,

  // oldest code change not yet delivered, from the reference model
  input wire [31:0] oldest_age
);

  // limits written by the testbench as it programs the block
  int phyupd_resp = 64;
  int phymstr_resp = 256;
  int type_window[4] = '{64, 256, 512, 1024};
  int phymstr_window = 1024;
  int age_max = 4096;
  int age_hard = 3904;
  int age_slack = 40;
  int retry_gap = 64;
  bit escalation_check = 1'b1;
  int ctrlupd_min = 8;
  int ctrlupd_max = 128;
  int lp_resp = 8;
  int lp_wakeup[16] = '{16, 32, 64, 128, 256, 512, 1024, 2048, 4096, 8192, 16384, 32768, 65535, 65535, 65535, 65535};
  int init_complete_limit = 1024;
  // a measurement phyupd (of this type) or a phymstr may rise over a refused low-power request
  int meas_type = -1;
  bit train_started = 1'b0;

  // the reset passes the two-flop synchronizer both ways: pready is low from the second edge that
  // samples rst_n low and every other output from the third
  int reset_entry = 3;

  // The block takes the port reset two edges late, so for two edges after rst_n falls its outputs
  // still hold values from before the clear. The counters restart after those edges, and the checks
  // start one edge later still, once the values they look back on are from after the clear.
  logic [2:0] port_rst_q;
  logic settled;
  logic settled_q;
  assign settled = rst_n && !(port_rst_q[1] && !port_rst_q[0]) && !(port_rst_q[2] && !port_rst_q[1]);

  always @(posedge clk) begin
    port_rst_q <= {port_rst_q[1:0], rst_n};
    settled_q <= settled;
  end

  int reset_low;
  int phyupd_unacked;
  int phymstr_unacked;
  int phyupd_window;
  int phymstr_window_cycles;
  logic [`FMP_PHYUPD_TYPE_W-1:0] window_type;
  int escalation_age;
  logic [31:0] oldest_age_prev;
  bit init_was_complete;
  int phyupd_gap;
  int phymstr_gap;
  bit phyupd_withdrawn;
  bit phymstr_withdrawn;
  bit phyupd_opened;
  bit phymstr_opened;
  logic phyupd_req_prev;
  logic controller_req_prev;
  logic [3:0] controller_reqs_prev;
  logic lp_refusable_prev;
  logic phymstr_req_prev;
  // cycles of a ctrlupd request after its acknowledge fell; from the 16th it is ignored
  int ctrlupd_tail;
  wire ctrlupd_counted = dfi_ctrlupd_req && ctrlupd_tail < 16;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_low <= reset_low < 1000 ? reset_low + 1 : reset_low;
    end else begin
      reset_low <= 0;
      reset_entry <= 3;
    end
    if (!settled) begin
      phyupd_unacked <= 0;
      phymstr_unacked <= 0;
      phyupd_window <= 0;
      phymstr_window_cycles <= 0;
      escalation_age <= 32'h7fffffff;
      init_was_complete <= 1'b0;
      phyupd_withdrawn <= 1'b0;
      phymstr_withdrawn <= 1'b0;
      phyupd_gap <= 0;
      phymstr_gap <= 0;
      phyupd_opened <= 1'b0;
      phymstr_opened <= 1'b0;
    end else begin
      // retry gap, counted once the acknowledge is low after a request that opened no window
      if (dfi_phyupd_req && dfi_phyupd_ack) phyupd_opened <= 1'b1;
      if (dfi_phyupd_req && phyupd_withdrawn && phyupd_unacked > 0) phyupd_withdrawn <= 1'b0;
      if (!dfi_phyupd_req && phyupd_req_prev) begin
        phyupd_opened <= 1'b0;
        if (!phyupd_opened) begin
          phyupd_withdrawn <= 1'b1;
          phyupd_gap <= 0;
        end
      end else if (phyupd_withdrawn && !dfi_phyupd_ack && !dfi_phyupd_req) begin
        phyupd_gap <= phyupd_gap + 1;
      end
      if (dfi_phymstr_req && dfi_phymstr_ack) phymstr_opened <= 1'b1;
      if (dfi_phymstr_req && phymstr_withdrawn && phymstr_unacked > 0) phymstr_withdrawn <= 1'b0;
      if (!dfi_phymstr_req && phymstr_req_prev) begin
        phymstr_opened <= 1'b0;
        if (!phymstr_opened) begin
          phymstr_withdrawn <= 1'b1;
          phymstr_gap <= 0;
        end
      end else if (phymstr_withdrawn && !dfi_phymstr_ack && !dfi_phymstr_req) begin
        phymstr_gap <= phymstr_gap + 1;
      end

      phyupd_unacked <= dfi_phyupd_req && !dfi_phyupd_ack ? phyupd_unacked + 1 : 0;
      phymstr_unacked <= dfi_phymstr_req && !dfi_phymstr_ack ? phymstr_unacked + 1 : 0;
      phyupd_window <= dfi_phyupd_req && dfi_phyupd_ack ? phyupd_window + 1 : 0;
      phymstr_window_cycles <= dfi_phymstr_req && dfi_phymstr_ack ? phymstr_window_cycles + 1 : 0;
      if (dfi_phyupd_req && !dfi_phyupd_ack) window_type <= dfi_phyupd_type;
      if (dfi_init_complete) init_was_complete <= 1'b1;

      // cycles since the last escalation that the ports show
      if (dfi_phymstr_req || irq) escalation_age <= 0;
      else if (escalation_age < 32'h7fffffff) escalation_age <= escalation_age + 1;
    end
    oldest_age_prev <= oldest_age;
    phyupd_req_prev <= settled && dfi_phyupd_req;
    phymstr_req_prev <= settled && dfi_phymstr_req;
    controller_req_prev <= ctrlupd_counted || dfi_lp_ctrl_req || dfi_lp_data_req || dfi_init_start;
    controller_reqs_prev <= {dfi_ctrlupd_req, dfi_lp_ctrl_req, dfi_lp_data_req, dfi_init_start};
    lp_refusable_prev <= !ctrlupd_counted && !dfi_init_start && !dfi_lp_ctrl_ack && !dfi_lp_data_ack;
    if (!settled || !dfi_ctrlupd_req) ctrlupd_tail <= 0;
    else if (dfi_ctrlupd_ack) ctrlupd_tail <= 1;
    else if (ctrlupd_tail > 0 && ctrlupd_tail < 1000) ctrlupd_tail <= ctrlupd_tail + 1;
  end

  // While a lane is at AGE_HARD an unacknowledged low-power request holds off no PHY request. The
  // age seen here counts from the APB completion and is scanned every eighth cycle, hence the margin.
  // The same holds for a due measurement and a training start; the low-power reference checks those.
  wire hard_age_prev = oldest_age_prev + 16 >= age_hard;
  // a dirty CA unit raises phyupd at once, and a retrain raises phymstr, over a refused low-power request
  bit ca_dirty = 1'b0;
  bit retrain_on = 1'b0;
  wire phy_raise_ok = !controller_req_prev || (lp_refusable_prev && (hard_age_prev || ca_dirty));
  wire phyupd_raise_ok = phy_raise_ok || (lp_refusable_prev && dfi_phyupd_type == meas_type);
  wire phymstr_raise_ok = phy_raise_ok || (lp_refusable_prev && (train_started || retrain_on));

  wire in_reset = !rst_n && reset_low >= reset_entry;
  logic phyupd_held;
  logic phymstr_held;
  int phyupd_release;
  int phymstr_release;
  logic phyupd_ack_stale;
  logic phymstr_ack_stale;

  // An acknowledge still high in the last cycle of the wait after its request ends the handshake
  // there, so it owns nothing from the next cycle on.
  wire phyupd_wait_over = !dfi_phyupd_req && dfi_phyupd_ack && phyupd_held && phyupd_release >= phyupd_resp - 1;
  wire phymstr_wait_over = !dfi_phymstr_req && dfi_phymstr_ack && phymstr_held && phymstr_release >= phymstr_resp - 1;
  wire phyupd_live = dfi_phyupd_req || (dfi_phyupd_ack && phyupd_held && !phyupd_ack_stale);
  wire phymstr_live = dfi_phymstr_req || (dfi_phymstr_ack && phymstr_held && !phymstr_ack_stale);
  wire ctrlupd_live = dfi_ctrlupd_ack;
  wire lp_live = dfi_lp_ctrl_ack || dfi_lp_data_ack;
  wire freq_live = !dfi_init_complete && init_was_complete;
  // a window whose acknowledge fell early finishes its lane while the request is still high
  wire owned = (dfi_phyupd_req && (dfi_phyupd_ack || phyupd_opened)) || (dfi_phymstr_req && dfi_phymstr_ack) || ctrlupd_live ||
               lp_live || !dfi_init_complete;

  // controller-initiated handshakes: cycle n of a request counts from its first high cycle and
  // keeps counting while its acknowledge is high
  int ctrlupd_cycle;
  int lp_ctrl_cycle;
  int lp_data_cycle;
  int lp_ctrl_released;
  int lp_data_released;
  int lp_ctrl_limit;
  int lp_data_limit;
  int init_released;
  logic ctrlupd_ack_prev;
  logic lp_ctrl_ack_prev;
  logic lp_data_ack_prev;
  logic init_complete_prev;
  logic init_start_prev;
  // a PHY handshake holds the interface from its request until request and acknowledge are low; a
  // stray acknowledge without a request holds nothing
  logic phy_busy_prev;
  logic ctrlupd_ack_window_prev;
  logic freq_busy_prev;
  logic lp_ack_prev;

  always @(posedge clk) begin
    if (!settled) begin
      ctrlupd_cycle <= 0;
      lp_ctrl_cycle <= 0;
      lp_data_cycle <= 0;
      lp_ctrl_released <= 0;
      lp_data_released <= 0;
      lp_ctrl_limit <= 65535;
      lp_data_limit <= 65535;
      init_released <= 0;
      ctrlupd_ack_prev <= 1'b0;
      lp_ctrl_ack_prev <= 1'b0;
      lp_data_ack_prev <= 1'b0;
      init_complete_prev <= 1'b0;
      init_start_prev <= 1'b0;
      phy_busy_prev <= 1'b0;
      phyupd_held <= 1'b0;
      phymstr_held <= 1'b0;
      phyupd_release <= 0;
      phymstr_release <= 0;
      phyupd_ack_stale <= 1'b0;
      phymstr_ack_stale <= 1'b0;
      freq_busy_prev <= 1'b0;
      lp_ack_prev <= 1'b0;
    end else begin
      ctrlupd_cycle <= dfi_ctrlupd_req || dfi_ctrlupd_ack ? ctrlupd_cycle + 1 : 0;
      lp_ctrl_cycle <= dfi_lp_ctrl_req || dfi_lp_ctrl_ack ? lp_ctrl_cycle + 1 : 0;
      lp_data_cycle <= dfi_lp_data_req || dfi_lp_data_ack ? lp_data_cycle + 1 : 0;
      lp_ctrl_released <= !dfi_lp_ctrl_req && dfi_lp_ctrl_ack ? lp_ctrl_released + 1 : 0;
      lp_data_released <= !dfi_lp_data_req && dfi_lp_data_ack ? lp_data_released + 1 : 0;
      if (dfi_lp_ctrl_ack && !lp_ctrl_ack_prev) lp_ctrl_limit <= lp_wakeup[dfi_lp_ctrl_wakeup];
      if (dfi_lp_data_ack && !lp_data_ack_prev) lp_data_limit <= lp_wakeup[dfi_lp_data_wakeup];
      init_released <= !dfi_init_start && !dfi_init_complete && init_was_complete ? init_released + 1 : 0;
      ctrlupd_ack_prev <= dfi_ctrlupd_ack;
      lp_ctrl_ack_prev <= dfi_lp_ctrl_ack;
      lp_data_ack_prev <= dfi_lp_data_ack;
      init_complete_prev <= dfi_init_complete;
      init_start_prev <= dfi_init_start;
      phy_busy_prev <= dfi_phyupd_req || dfi_phymstr_req || (dfi_phyupd_ack && phyupd_held) ||
                       (dfi_phymstr_ack && phymstr_held);
      phyupd_held <= dfi_phyupd_req || (dfi_phyupd_ack && phyupd_held && !phyupd_wait_over);
      phymstr_held <= dfi_phymstr_req || (dfi_phymstr_ack && phymstr_held && !phymstr_wait_over);
      phyupd_release <= !dfi_phyupd_req && dfi_phyupd_ack && phyupd_held ? phyupd_release + 1 : 0;
      phymstr_release <= !dfi_phymstr_req && dfi_phymstr_ack && phymstr_held ? phymstr_release + 1 : 0;
      phyupd_ack_stale <= dfi_phyupd_ack && (phyupd_ack_stale || phyupd_wait_over);
      phymstr_ack_stale <= dfi_phymstr_ack && (phymstr_ack_stale || phymstr_wait_over);
      freq_busy_prev <= dfi_init_start || (!dfi_init_complete && init_was_complete);
      lp_ack_prev <= dfi_lp_ctrl_ack || dfi_lp_data_ack;
    end
  end

  // the cycle number of the present cycle, from the counts of the previous one
  wire [31:0] ctrlupd_now = ctrlupd_cycle + 1;
  wire [31:0] lp_ctrl_now = lp_ctrl_cycle + 1;
  wire [31:0] lp_data_now = lp_data_cycle + 1;
  wire phy_req = dfi_phyupd_req || dfi_phymstr_req;

  // ctrlupd: acknowledged in cycles 1 to tctrlupd_min of a request, never against a PHY request or
  // another owner, and low again by cycle tctrlupd_max
  a_ctrlupd_ack_in_time: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_ctrlupd_ack && !ctrlupd_ack_prev |->
      ctrlupd_cycle > 0 && ctrlupd_now <= ctrlupd_min)
    else $error("dfi_ctrlupd_ack rose in cycle %0d of the request, tctrlupd_min %0d", ctrlupd_now, ctrlupd_min);

  a_ctrlupd_ack_max: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_ctrlupd_ack |-> ctrlupd_now < ctrlupd_max)
    else $error("dfi_ctrlupd_ack high in cycle %0d of the request, tctrlupd_max %0d", ctrlupd_now, ctrlupd_max);

  a_ctrlupd_ack_owner: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_ctrlupd_ack && !ctrlupd_ack_prev |->
      !phy_busy_prev && !phy_req && !lp_ack_prev && !freq_busy_prev)
    else $error("dfi_ctrlupd_ack rose while another handshake owned the interface or a PHY request was raised");

  // low power: acknowledged in cycles 1 to tlp_resp, never against a PHY request, a PHY or ctrlupd window
  // or a frequency change; the acknowledge stays high while the request is, and falls within the
  // wakeup time of the code sampled as it rose
  a_lp_ctrl_ack_in_time: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_lp_ctrl_ack && !lp_ctrl_ack_prev |->
      lp_ctrl_cycle > 0 && lp_ctrl_now <= lp_resp)
    else $error("dfi_lp_ctrl_ack rose in cycle %0d of the request, tlp_resp %0d", lp_ctrl_now, lp_resp);

  a_lp_data_ack_in_time: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_lp_data_ack && !lp_data_ack_prev |->
      lp_data_cycle > 0 && lp_data_now <= lp_resp)
    else $error("dfi_lp_data_ack rose in cycle %0d of the request, tlp_resp %0d", lp_data_now, lp_resp);

  a_lp_ack_owner: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q &&
      ((dfi_lp_ctrl_ack && !lp_ctrl_ack_prev) || (dfi_lp_data_ack && !lp_data_ack_prev)) |->
      !phy_busy_prev && !phy_req && !ctrlupd_ack_prev && !dfi_ctrlupd_ack && !freq_busy_prev)
    else $error("low-power acknowledge rose while another handshake owned the interface or a PHY request was raised");

  a_lp_ctrl_ack_hold: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_lp_ctrl_req && lp_ctrl_ack_prev |-> dfi_lp_ctrl_ack)
    else $error("dfi_lp_ctrl_ack fell while the request was high");

  a_lp_data_ack_hold: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_lp_data_req && lp_data_ack_prev |-> dfi_lp_data_ack)
    else $error("dfi_lp_data_ack fell while the request was high");

  a_lp_ctrl_wakeup: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_lp_ctrl_ack && !dfi_lp_ctrl_req |-> lp_ctrl_released < lp_ctrl_limit)
    else $error("dfi_lp_ctrl_ack high %0d cycles after the request fell, wakeup time %0d", lp_ctrl_released + 1,
                lp_ctrl_limit);

  a_lp_data_wakeup: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_lp_data_ack && !dfi_lp_data_req |-> lp_data_released < lp_data_limit)
    else $error("dfi_lp_data_ack high %0d cycles after the request fell, wakeup time %0d", lp_data_released + 1,
                lp_data_limit);

  // no command injected in a residency
  a_lp_no_command: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_lp_ctrl_ack || dfi_lp_data_ack |-> m_cmd_valid == '0 && m_cmd_wrdata_valid == '0)
    else $error("command injected during a low-power residency");

  // frequency change: init_complete falls only on a request, rises only once init_start is low, and
  // within tinit_complete of its fall
  a_init_fall: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && !dfi_init_complete && init_complete_prev |-> init_start_prev)
    else $error("dfi_init_complete fell without dfi_init_start");

  a_init_rise: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_init_complete && !init_complete_prev && init_was_complete |-> !init_start_prev)
    else $error("dfi_init_complete rose while dfi_init_start was high");

  a_init_complete_time: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && !dfi_init_complete && !dfi_init_start && init_was_complete |->
      init_released < init_complete_limit)
    else $error("dfi_init_complete low %0d cycles after dfi_init_start fell, tinit_complete %0d", init_released + 1,
                init_complete_limit);

  // code changes only in an owned window, initialization or low-power residency
  a_beat_in_window: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && m_code_valid |-> owned)
    else $error("code-bus beat outside an owned window");

  // one owner at a time
  a_one_owner: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q |-> $onehot0({phyupd_live, phymstr_live, ctrlupd_live, lp_live, freq_live}))
    else $error("more than one handshake owns the interface");

  // unacknowledged requests are withdrawn within the response time plus one
  a_phyupd_withdraw: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q |-> phyupd_unacked <= phyupd_resp)
    else $error("dfi_phyupd_req held %0d cycles without acknowledge", phyupd_unacked);

  a_phymstr_withdraw: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q |-> phymstr_unacked <= phymstr_resp)
    else $error("dfi_phymstr_req held %0d cycles without acknowledge", phymstr_unacked);

  // no new request within the retry gap of a withdrawal
  a_phyupd_retry_gap: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_phyupd_req && !phyupd_req_prev && phyupd_withdrawn |-> phyupd_gap >= retry_gap)
    else $error("phyupd raised %0d cycles after a withdrawal", phyupd_gap);

  a_phymstr_retry_gap: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_phymstr_req && !phymstr_req_prev && phymstr_withdrawn |->
      phymstr_gap >= retry_gap)
    else $error("phymstr raised %0d cycles after a withdrawal", phymstr_gap);

  // a PHY request rises only when no controller request was high
  a_phyupd_raise: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_phyupd_req && !phyupd_req_prev |-> phyupd_raise_ok)
    else $error("dfi_phyupd_req raised while a controller request was high (ctrlupd, lp_ctrl, lp_data, init_start %b)",
                $sampled(controller_reqs_prev));

  a_phymstr_raise: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_phymstr_req && !phymstr_req_prev |-> phymstr_raise_ok)
    else $error("dfi_phymstr_req raised while a controller request was high (ctrlupd, lp_ctrl, lp_data, init_start %b)",
                $sampled(controller_reqs_prev));

  a_phyupd_type_zero: assert property (@(posedge clk) disable iff (!rst_n)
    !dfi_phyupd_req |-> dfi_phyupd_type == '0)
    else $error("dfi_phyupd_type not zero without a request");

  // read data only in the completing cycle of an accepted read
  a_prdata_zero: assert property (@(posedge clk) disable iff (!rst_n)
    !(s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite && !s_apb_pslverr) |-> s_apb_prdata == '0)
    else $error("prdata 0x%08h outside the completing cycle of an accepted read", s_apb_prdata);

  // window lengths, acknowledge to request low
  a_phyupd_window: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q |-> phyupd_window <= type_window[window_type])
    else $error("phyupd window of type %0d open %0d cycles", window_type, phyupd_window);

  a_phymstr_window: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q |-> phymstr_window_cycles <= phymstr_window)
    else $error("phymstr window open %0d cycles", phymstr_window_cycles);

  a_phyupd_type_stable: assert property (@(posedge clk) disable iff (!rst_n)
    settled && settled_q && dfi_phyupd_req && $past(dfi_phyupd_req) |-> $stable(dfi_phyupd_type))
    else $error("dfi_phyupd_type changed while the request is high");

  // every change served or escalated within AGE_MAX; the slack covers the landing of the change and
  // a phyupd request or a controller request that holds the phymstr request back
  a_age: assert property (@(posedge clk) disable iff (!rst_n || !escalation_check)
    settled && settled_q && oldest_age > age_max + age_slack + phyupd_resp |->
      escalation_age <= oldest_age - age_max)
    else $error("code change unserved for %0d cycles without escalation", $sampled(oldest_age));

  // idle outputs in reset, no transfer accepted
  a_reset_idle: assert property (@(posedge clk)
    in_reset |-> !dfi_phyupd_req && !dfi_ctrlupd_ack && !dfi_phymstr_req && !dfi_lp_ctrl_ack && !dfi_lp_data_ack &&
                 !dfi_init_complete && !m_code_valid && m_cmd_valid == '0 && m_cmd_wrdata_valid == '0)
    else $error("output not idle in reset: phyupd %b ctrlupd_ack %b phymstr %b lp_ack %b%b init_complete %b code %b cmd %b wrdata %b",
                dfi_phyupd_req, dfi_ctrlupd_ack, dfi_phymstr_req, dfi_lp_ctrl_ack, dfi_lp_data_ack, dfi_init_complete,
                m_code_valid, m_cmd_valid, m_cmd_wrdata_valid);

  a_reset_pready: assert property (@(posedge clk)
    !rst_n && reset_low >= 2 |-> !s_apb_pready)
    else $error("pready high in reset");

  // Read VREF moves by one code per applied update. The testbench lists the codes that writes of code
  // 5 bring, lets the next beat take any code after training or a set-point change, and counts the
  // steps its reference predicts, which exceed one only after a hold ended without a stream. Training
  // beats sweep code 5, so the check pauses while a program runs.
  int vref_written[16][$];
  bit vref_any[16];
  int vref_steps[16];
  bit vref_pause = 1'b0;
  int vref_last[16];

  function automatic int distance(int a, int b);
    return a > b ? a - b : b - a;
  endfunction

  // a later write replaces an earlier one, so only the newest few can still reach the PHY
  function automatic void vref_write_seen(int lane, int code);
    vref_written[lane].push_back(code);
    if (vref_written[lane].size() > 4) void'(vref_written[lane].pop_front());
  endfunction

  function automatic void vref_rebase(int lane);
    vref_any[lane] = 1'b1;
    vref_written[lane].delete();
    vref_steps[lane] = 0;
  endfunction

  always @(posedge clk) begin : vref_step_check
    int vref_lane;
    int vref_code;
    int vref_allowed;
    int vref_match;
    if (!settled) begin
      for (int l = 0; l < 16; l++) begin
        vref_last[l] = -1;
        vref_rebase(l);
      end
    end else if (m_code_valid && m_code_group == `FMP_GROUP_BYTE) begin
      vref_lane = (int'(m_code_channel) * NUM_RANKS + int'(m_code_rank)) * 2 + int'(m_code_byte);
      vref_code = int'(m_code_data[8*`FMP_VREF_CODE+:8]);
      vref_allowed = vref_steps[vref_lane] > 1 ? vref_steps[vref_lane] : 1;
      vref_match = -1;
      for (int i = 0; i < vref_written[vref_lane].size(); i++)
        if (distance(vref_code, vref_written[vref_lane][i]) <= vref_allowed) vref_match = i;
      if (!vref_pause && dfi_init_complete && vref_last[vref_lane] >= 0 && !vref_any[vref_lane] && vref_match < 0 &&
          distance(vref_code, vref_last[vref_lane]) > vref_allowed)
        $error("lane %0d read VREF moved from %0d to %0d with %0d steps predicted", vref_lane, vref_last[vref_lane],
               vref_code, vref_steps[vref_lane]);
      for (int i = 0; i < vref_match; i++) void'(vref_written[vref_lane].pop_front());
      vref_any[vref_lane] = 1'b0;
      vref_last[vref_lane] = vref_code;
      vref_steps[vref_lane] = 0;
    end
  end

endmodule
