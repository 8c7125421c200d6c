// =============================================================================
// hmk_mgmt_inband_syn_top.sv
// Flat-port synthesis top for hmk_mgmt_inband
// =============================================================================

module hmk_mgmt_inband_syn_top
  import hmk_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             request_valid,
    output logic             request_ready,
    input  logic  [VC_W-1:0] request_vc,
    input  flit_t            request_flit,
    input  logic             request_coming,
    output logic             request_credit_valid,
    output logic  [VC_W-1:0] request_credit_vc,
    output logic             response_valid,
    output logic             response_unchecked,
    output logic  [VC_W-1:0] response_vc,
    output flit_t            response_flit,
    input  logic             response_credit_valid,
    input  logic  [VC_W-1:0] response_credit_vc,
    output logic             access_req,
    output logic             access_write,
    output logic  [    15:0] access_address,
    output logic  [    31:0] access_wdata,
    input  logic             access_grant,
    input  logic             access_done,
    input  logic  [    31:0] access_rdata,
    input  logic             access_error,
    output logic             served,
    output logic             discarded,
    output logic             busy,
    output logic             upset_corrected
);

  hmk_txq_if request ();
  hmk_credit_if request_credit ();
  hmk_flit_if response ();
  hmk_credit_if response_credit ();

  // Requests from the output queue of port 0
  assign request.valid         = request_valid;
  assign request_ready         = request.ready;
  assign request.vc            = request_vc;
  assign request.flit          = request_flit;
  assign request.coming        = request_coming;
  assign request_credit_valid  = request_credit.valid;
  assign request_credit_vc     = request_credit.vc;

  // Responses to the input buffer of port 0
  assign response_valid        = response.valid;
  assign response_unchecked    = response.unchecked;
  assign response_vc           = response.vc;
  assign response_flit         = response.flit;
  assign response_credit.valid = response_credit_valid;
  assign response_credit.vc    = response_credit_vc;

  hmk_mgmt_inband u_inband (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (request),
      .request_credit (request_credit),
      .response       (response),
      .response_credit(response_credit),
      .access_req     (access_req),
      .access_write   (access_write),
      .access_address (access_address),
      .access_wdata   (access_wdata),
      .access_grant   (access_grant),
      .access_done    (access_done),
      .access_rdata   (access_rdata),
      .access_error   (access_error),
      .served         (served),
      .discarded      (discarded),
      .busy           (busy),
      .upset_corrected(upset_corrected)
  );

endmodule
