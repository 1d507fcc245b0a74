rtl/chk/bf_qm_refcount_formal_sva.sv
rtl/chk/bf_buf_alloc_formal_sva.sv
rtl/chk/bf_gate_engine_formal_sva.sv
rtl/chk/bf_qm_order_formal_sva.sv
