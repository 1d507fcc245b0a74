# Frame preemption tests of bf_bridge, included by dv/top.mk
PREEMPT_TESTS := uc2_preempt pre_verify pre_fragments pre_sweep pre_resets pre_guard_band \
                 pre_hold_release pre_guard_hold pre_express_guard0 \
                 pre_express_guard1 pre_express_guard2 pre_express_guard3 pre_guard_hold_wire \
                 pre_hold_rest pre_port_config pre_tx_enable \
                 pre_inactive_order pre_inactive_verify pre_inactive_stop
