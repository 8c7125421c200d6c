// =============================================================================
// hmk_route_bind.sv
// Checker bind for the route units
// =============================================================================

bind hmk_route hmk_route_chk #(
    .PORT(PORT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .front_valid(front.valid),
    .front_word(front.word),
    .abort(front.abort),
    .pop(front.pop),
    .pop_vc(front.pop_vc),
    .discard(front.discard),
    .discard_vc(front.discard_vc),
    .valid(route.valid),
    .vc_mask(route.vc_mask),
    .rewrite(route.rewrite),
    .ack(route.ack),
    .hold(timeout.hold),
    .lookup_req(lookup.req),
    .lookup_vc(lookup.vc),
    .lookup_early(request_early),
    .front_empty(front.empty),
    .rsp_valid(lookup.rsp_valid),
    .rsp_vc(lookup.rsp_vc),
    .idle({
      state_q[3] == STATE_IDLE,
      state_q[2] == STATE_IDLE,
      state_q[1] == STATE_IDLE,
      state_q[0] == STATE_IDLE
    }),
    .awaiting({
      state_q[3] inside {STATE_LOOKUP, STATE_FLUSH},
      state_q[2] inside {STATE_LOOKUP, STATE_FLUSH},
      state_q[1] inside {STATE_LOOKUP, STATE_FLUSH},
      state_q[0] inside {STATE_LOOKUP, STATE_FLUSH}
    }),
    .dropping({
      state_q[3] == STATE_DROP,
      state_q[2] == STATE_DROP,
      state_q[1] == STATE_DROP,
      state_q[0] == STATE_DROP
    }),
    .withdraw(withdraw),
    .adaptive_set({
      g_select[3].g_adaptive.nonminimal_set,
      g_select[3].g_adaptive.minimal_set,
      g_select[2].g_adaptive.nonminimal_set,
      g_select[2].g_adaptive.minimal_set
    }),
    .adaptive_best({
      g_select[3].g_adaptive.nonminimal_best,
      g_select[3].g_adaptive.minimal_best,
      g_select[2].g_adaptive.nonminimal_best,
      g_select[2].g_adaptive.minimal_best
    })
);
