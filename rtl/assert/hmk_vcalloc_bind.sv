// =============================================================================
// hmk_vcalloc_bind.sv
// Checker bind for the VC allocator
// =============================================================================

bind hmk_vcalloc hmk_vcalloc_chk #(
    .REQUESTERS (REQUESTERS),
    .ABORT_BY_VC(ABORT_BY_VC),
    .STAGED     (STAGED)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .request          (request),
    .vc_mask          (vc_mask),
    .abort            (abort),
    .abort_vc         (abort_vc),
    .available        (available),
    .release_valid    (release_valid),
    .release_vc       (release_vc),
    .grant            (grant),
    .grant_vc         (grant_vc),
    .pending_valid    (pending_valid),
    .pending_free     (pending_free),
    .pending_requester(pending_requester),
    .active           (active),
    .busy             (busy),
    .owner            (owner),
    .next_valid       (next_valid),
    .next_owner       (next_owner)
);
