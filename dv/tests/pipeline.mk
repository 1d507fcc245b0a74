# Ingress pipeline tests of bf_bridge, included by dv/top.mk

PIPELINE_TESTS := pipe_vlan pipe_stream_id pipe_stream_1024 pipe_seqgen pipe_table_race pipe_sdu_sf \
                  err_no_cell err_learn_bucket_full err_max_frame_crossing \
                  err_counter_burst err_tx_underrun pipe_age_learn
