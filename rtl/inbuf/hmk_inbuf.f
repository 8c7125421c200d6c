rtl/inbuf/hmk_inbuf_select.sv
rtl/inbuf/hmk_inbuf_alloc.sv
rtl/inbuf/hmk_inbuf_vc.sv
rtl/inbuf/hmk_inbuf.sv
