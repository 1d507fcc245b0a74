# Stream policing and FRER recovery tests of bf_bridge, included by dv/top.mk

STREAM_TESTS := uc4_frer frer_wrap_dup frer_timeout frer_vector_match frer_rogue frer_latent \
                uc5_babbler uc5_babbler_ct dr_babbler_ct psfp_meter_limits psfp_meter_color psfp_meter_ct \
                psfp_meter_b2b psfp_gate_octets psfp_gate_ipv ats_order \
                ats_residence psfp_gate_step psfp_gate_short psfp_gate_edge
