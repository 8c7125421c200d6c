// =============================================================================
// hmk_prim_bind.sv
// Checker binds for the primitives
// =============================================================================

bind hmk_fifo hmk_prim_chk_fifo #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .wdata(wdata),
    .pop  (pop),
    .rdata(rdata),
    .full (full),
    .empty(empty),
    .count(count)
);

bind hmk_rr_arb hmk_prim_chk_arb #(
    .N          (N),
    .ROUND_ROBIN(1'b1)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .arrive ('0),
    .gnt    (gnt)
);

bind hmk_age_arb hmk_prim_chk_arb #(
    .N          (N),
    .ROUND_ROBIN(1'b0)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(1'b0),
    .arrive (arrive),
    .gnt    (gnt)
);

bind hmk_ram_1r1w hmk_prim_chk_ram #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

bind hmk_ram_1rw hmk_prim_chk_ram #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk  (clk),
    .we   (en && we),
    .waddr(addr),
    .re   (en && !we),
    .raddr(addr)
);
