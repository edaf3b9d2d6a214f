`include "fmp_defs.vh"

module fmp_lp_admit (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_OWNER_W-1:0] owner,
    input wire ctrlupd_claim,
    input wire hard_age,
    input wire freq_quiet,
    input wire dfi_init_start,
    input wire dfi_ctrlupd_req,
    input wire dfi_ctrlupd_ack,
    input wire dfi_phyupd_req,
    input wire dfi_phyupd_ack,
    input wire dfi_phymstr_req,
    input wire dfi_phymstr_ack,
    input wire phyupd_ack_stale,
    input wire phymstr_ack_stale,

    output wire eligible,
    output wire tail_ok
);

  wire owner_none = (owner == `FMP_OWNER_NONE);
  wire lp_grant = (owner == `FMP_OWNER_LOWPOWER);

  reg  ctrlupd_prev_reg;
  wire ctrlupd_rise = dfi_ctrlupd_req & ~ctrlupd_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrlupd_prev_reg <= 1'b0;
    end else begin
      ctrlupd_prev_reg <= dfi_ctrlupd_req;
    end
  end

  // with the owner NONE a PHY acknowledge is stale or answers no request, and
  // either way it holds off nothing
  wire first_ok = owner_none & ~ctrlupd_claim & ~ctrlupd_rise & ~dfi_phyupd_req & ~dfi_phymstr_req;
  assign eligible = rst_n & freq_quiet & ~dfi_init_start & ~hard_age & (first_ok | lp_grant);

  // the release cycles of a PHY or ctrlupd handshake that has ended; an
  // acknowledge left high after its handshake ended at the bound holds off nothing
  wire phyupd_ack_live = dfi_phyupd_ack & ~phyupd_ack_stale;
  wire phymstr_ack_live = dfi_phymstr_ack & ~phymstr_ack_stale;
  wire owner_leaving = (owner == `FMP_OWNER_PHYUPD) | (owner == `FMP_OWNER_PHYMSTR) |
      (owner == `FMP_OWNER_CTRLUPD);
  assign tail_ok = rst_n & freq_quiet & ~dfi_init_start & owner_leaving & ~dfi_ctrlupd_req &
      ~dfi_ctrlupd_ack & ~dfi_phyupd_req & ~phyupd_ack_live & ~dfi_phymstr_req & ~phymstr_ack_live;

endmodule
