module fmp_tb_cover (
  input wire clk,
  input wire rst_n,

  input wire dfi_phyupd_req,
  input wire dfi_phyupd_ack,
  input wire dfi_ctrlupd_req,
  input wire dfi_ctrlupd_ack,
  input wire dfi_phymstr_req,
  input wire dfi_phymstr_ack,
  input wire dfi_lp_ctrl_req,
  input wire dfi_lp_ctrl_ack,
  input wire dfi_lp_data_req,
  input wire dfi_lp_data_ack,
  input wire dfi_init_start,

  input wire m_code_valid,

  // hold exits of the read VREF reference, one cycle each
  input wire [7:0] vref_hold_exit,

  // command/address events of the testbench monitor, one cycle each
  input wire [9:0] ca_events
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire phy_waiting = (dfi_phyupd_req && !dfi_phyupd_ack) || (dfi_phymstr_req && !dfi_phymstr_ack);
  wire phy_window = (dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack);
  wire lp_req = dfi_lp_ctrl_req || dfi_lp_data_req;
  wire lp_ack = dfi_lp_ctrl_ack || dfi_lp_data_ack;
  wire owner_none = !dfi_phyupd_req && !dfi_phyupd_ack && !dfi_phymstr_req && !dfi_phymstr_ack &&
      !dfi_ctrlupd_ack && !lp_ack && !dfi_init_start;

  // handshakes served
  c_phyupd_window :
  cover property (dfi_phyupd_req && $rose(dfi_phyupd_ack));
  c_phymstr_window :
  cover property (dfi_phymstr_req && $rose(dfi_phymstr_ack));
  c_ctrlupd_acknowledged :
  cover property ($rose(dfi_ctrlupd_ack));
  c_lp_acknowledged :
  cover property ($rose(lp_ack));
  c_code_in_residency :
  cover property (lp_ack && m_code_valid);

  // collision table
  c_ctrlupd_against_phy_request :
  cover property ($rose(dfi_ctrlupd_req) && (dfi_phyupd_req || dfi_phymstr_req));
  c_lp_against_phy_request :
  cover property ($rose(lp_req) && phy_waiting);
  c_lp_in_open_window :
  cover property ($rose(lp_req) && (phy_window || dfi_ctrlupd_ack || dfi_init_start));
  c_init_against_phy_request :
  cover property ($rose(dfi_init_start) && phy_waiting);
  c_init_in_open_window :
  cover property ($rose(dfi_init_start) && (phy_window || dfi_ctrlupd_ack));
  c_init_in_residency :
  cover property ($rose(dfi_init_start) && lp_ack);
  c_ack_at_withdrawal :
  cover property (($fell(dfi_phyupd_req) && $rose(dfi_phyupd_ack)) ||
                  ($fell(dfi_phymstr_req) && $rose(dfi_phymstr_ack)));
  c_ack_without_request :
  cover property (($rose(dfi_phyupd_ack) && !dfi_phyupd_req && !$past(dfi_phyupd_req)) ||
                  ($rose(dfi_phymstr_ack) && !dfi_phymstr_req && !$past(dfi_phymstr_req)));
  c_ctrlupd_with_lp_request :
  cover property ($past(owner_none) && $rose(dfi_ctrlupd_req) && $rose(lp_req));

  // cycles of a ctrlupd request after its acknowledge fell
  int ctrlupd_tail;
  always @(posedge clk) begin
    if (!rst_n || !dfi_ctrlupd_req) ctrlupd_tail <= 0;
    else if (dfi_ctrlupd_ack) ctrlupd_tail <= 1;
    else if (ctrlupd_tail > 0 && ctrlupd_tail < 1000) ctrlupd_tail <= ctrlupd_tail + 1;
  end

  c_served_past_ctrlupd_bound :
  cover property (dfi_ctrlupd_req && ctrlupd_tail > 16 &&
                  ($rose(lp_ack) || $rose(dfi_phyupd_req) || $rose(dfi_phymstr_req)));

  // read VREF hold exits
  c_vref_exit_served :
  cover property (vref_hold_exit[0]);
  c_vref_exit_clamp :
  cover property (vref_hold_exit[1]);
  c_vref_exit_stale :
  cover property (vref_hold_exit[2]);
  c_vref_exit_train_drop :
  cover property (vref_hold_exit[3]);
  c_vref_exit_train_write :
  cover property (vref_hold_exit[4]);
  c_vref_exit_apb_write :
  cover property (vref_hold_exit[5]);
  c_vref_exit_fsp :
  cover property (vref_hold_exit[6]);
  c_vref_exit_enable :
  cover property (vref_hold_exit[7]);

  // command/address drift tracking
  c_ca_update_phyupd :
  cover property (ca_events[0]);
  c_ca_update_phymstr :
  cover property (ca_events[1]);
  c_ca_retrain_start :
  cover property (ca_events[2]);
  c_ca_retrain_clean :
  cover property (ca_events[3]);
  c_ca_retrain_failed :
  cover property (ca_events[4]);
  c_ca_mode_unknown :
  cover property (ca_events[5]);
  c_ca_fw_start_held :
  cover property (ca_events[6]);
  c_ca_lp_refused_dirty :
  cover property (ca_events[7]);
  c_ca_freq_stream :
  cover property (ca_events[8]);
  c_ca_disarmed :
  cover property (ca_events[9]);

endmodule
