TESTS += top_bringup
top_bringup.files := dv/top/tb.f
top_bringup.top := tb_fer_link
top_bringup.seeds := 1 2
top_bringup.args := +test=bringup
top_bringup.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_bringup_x4
top_bringup_x4.files := dv/top/tb.f
top_bringup_x4.top := tb_fer_link
top_bringup_x4.seeds := 1
top_bringup_x4.args := +test=bringup
top_bringup_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_traffic
top_traffic.files := dv/top/tb.f
top_traffic.top := tb_fer_link
top_traffic.seeds := 1 2
top_traffic.args := +test=traffic
top_traffic.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_traffic_x4
top_traffic_x4.files := dv/top/tb.f
top_traffic_x4.top := tb_fer_link
top_traffic_x4.seeds := 1
top_traffic_x4.args := +test=traffic
top_traffic_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_traffic_d64
top_traffic_d64.files := dv/top/tb.f
top_traffic_d64.top := tb_fer_link
top_traffic_d64.seeds := 1
top_traffic_d64.args := +test=traffic
top_traffic_d64.params := NUM_LANES=8 SLOT_DEPTH=64

TESTS += top_traffic_d192
top_traffic_d192.files := dv/top/tb.f
top_traffic_d192.top := tb_fer_link
top_traffic_d192.seeds := 1
top_traffic_d192.args := +test=traffic
top_traffic_d192.params := NUM_LANES=8 SLOT_DEPTH=192

TESTS += top_traffic_d256
top_traffic_d256.files := dv/top/tb.f
top_traffic_d256.top := tb_fer_link
top_traffic_d256.seeds := 1
top_traffic_d256.args := +test=traffic
top_traffic_d256.params := NUM_LANES=8 SLOT_DEPTH=256

TESTS += top_skew
top_skew.files := dv/top/tb.f
top_skew.top := tb_fer_link
top_skew.seeds := 1
top_skew.args := +test=skew
top_skew.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_burst
top_burst.files := dv/top/tb.f
top_burst.top := tb_fer_link
top_burst.seeds := 1
top_burst.args := +test=burst
top_burst.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_burst_x4
top_burst_x4.files := dv/top/tb.f
top_burst_x4.top := tb_fer_link
top_burst_x4.seeds := 1
top_burst_x4.args := +test=burst
top_burst_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_latency
top_latency.files := dv/top/tb.f
top_latency.top := tb_fer_link
top_latency.seeds := 1
top_latency.args := +test=latency
top_latency.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_latency_x4
top_latency_x4.files := dv/top/tb.f
top_latency_x4.top := tb_fer_link
top_latency_x4.seeds := 1
top_latency_x4.args := +test=latency
top_latency_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_throughput
top_throughput.files := dv/top/tb.f
top_throughput.top := tb_fer_link
top_throughput.seeds := 1
top_throughput.args := +test=throughput
top_throughput.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_throughput_d64
top_throughput_d64.files := dv/top/tb.f
top_throughput_d64.top := tb_fer_link
top_throughput_d64.seeds := 1
top_throughput_d64.args := +test=throughput
top_throughput_d64.params := NUM_LANES=8 SLOT_DEPTH=64

TESTS += top_contain_crc
top_contain_crc.files := dv/top/tb.f
top_contain_crc.top := tb_fer_link
top_contain_crc.seeds := 1 2
top_contain_crc.args := +test=contain_crc
top_contain_crc.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_contain_crc_x4
top_contain_crc_x4.files := dv/top/tb.f
top_contain_crc_x4.top := tb_fer_link
top_contain_crc_x4.seeds := 1
top_contain_crc_x4.args := +test=contain_crc
top_contain_crc_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_contain_sequence
top_contain_sequence.files := dv/top/tb.f
top_contain_sequence.top := tb_fer_link
top_contain_sequence.seeds := 1
top_contain_sequence.args := +test=contain_sequence
top_contain_sequence.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_contain_protocol
top_contain_protocol.files := dv/top/tb.f
top_contain_protocol.top := tb_fer_link
top_contain_protocol.seeds := 1
top_contain_protocol.args := +test=contain_protocol
top_contain_protocol.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_uncorrectable
top_uncorrectable.files := dv/top/tb.f
top_uncorrectable.top := tb_fer_link
top_uncorrectable.seeds := 1
top_uncorrectable.args := +test=uncorrectable
top_uncorrectable.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_host_viral
top_host_viral.files := dv/top/tb.f
top_host_viral.top := tb_fer_link
top_host_viral.seeds := 1
top_host_viral.args := +test=host_viral
top_host_viral.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_credit_loss
top_credit_loss.files := dv/top/tb.f
top_credit_loss.top := tb_fer_link
top_credit_loss.seeds := 1
top_credit_loss.args := +test=credit_loss
top_credit_loss.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_soft_contain
top_soft_contain.files := dv/top/tb.f
top_soft_contain.top := tb_fer_link
top_soft_contain.seeds := 1
top_soft_contain.args := +test=soft_contain
top_soft_contain.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_reset
top_reset.files := dv/top/tb.f
top_reset.top := tb_fer_link
top_reset.seeds := 1 2
top_reset.args := +test=reset
top_reset.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_flush_stall
top_flush_stall.files := dv/top/tb.f
top_flush_stall.top := tb_fer_link
top_flush_stall.seeds := 1
top_flush_stall.args := +test=flush_stall
top_flush_stall.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_degrade
top_degrade.files := dv/top/tb.f
top_degrade.top := tb_fer_link
top_degrade.seeds := 1 2
top_degrade.args := +test=degrade
top_degrade.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_remap
top_remap.files := dv/top/tb.f
top_remap.top := tb_fer_link
top_remap.seeds := 1
top_remap.args := +test=remap
top_remap.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_viral_sweep
top_viral_sweep.files := dv/top/tb.f
top_viral_sweep.top := tb_fer_link
top_viral_sweep.seeds := 1
top_viral_sweep.args := +test=viral_sweep
top_viral_sweep.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_viral_sweep_x4
top_viral_sweep_x4.files := dv/top/tb.f
top_viral_sweep_x4.top := tb_fer_link
top_viral_sweep_x4.seeds := 1
top_viral_sweep_x4.args := +test=viral_sweep
top_viral_sweep_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_sw_switch
top_sw_switch.files := dv/top/tb.f
top_sw_switch.top := tb_fer_link
top_sw_switch.seeds := 1 2
top_sw_switch.args := +test=sw_switch
top_sw_switch.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_both_request
top_both_request.files := dv/top/tb.f
top_both_request.top := tb_fer_link
top_both_request.seeds := 1
top_both_request.args := +test=both_request
top_both_request.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_switch_uncorrectable
top_switch_uncorrectable.files := dv/top/tb.f
top_switch_uncorrectable.top := tb_fer_link
top_switch_uncorrectable.seeds := 1 2
top_switch_uncorrectable.args := +test=switch_uncorrectable
top_switch_uncorrectable.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_new_map_burst
top_new_map_burst.files := dv/top/tb.f
top_new_map_burst.top := tb_fer_link
top_new_map_burst.seeds := 1
top_new_map_burst.args := +test=new_map_burst
top_new_map_burst.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_recovery
top_recovery.files := dv/top/tb.f
top_recovery.top := tb_fer_link
top_recovery.seeds := 1
top_recovery.args := +test=recovery
top_recovery.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_recovery_x4
top_recovery_x4.files := dv/top/tb.f
top_recovery_x4.top := tb_fer_link
top_recovery_x4.seeds := 1
top_recovery_x4.args := +test=recovery_x4
top_recovery_x4.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_standby_skew
top_standby_skew.files := dv/top/tb.f
top_standby_skew.top := tb_fer_link
top_standby_skew.seeds := 1
top_standby_skew.args := +test=standby_skew
top_standby_skew.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_shrink_full
top_shrink_full.files := dv/top/tb.f
top_shrink_full.top := tb_fer_link
top_shrink_full.seeds := 1
top_shrink_full.args := +test=shrink_full
top_shrink_full.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_shrink_full_x4
top_shrink_full_x4.files := dv/top/tb.f
top_shrink_full_x4.top := tb_fer_link
top_shrink_full_x4.seeds := 1
top_shrink_full_x4.args := +test=shrink_full
top_shrink_full_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_shrink_grow
top_shrink_grow.files := dv/top/tb.f
top_shrink_grow.top := tb_fer_link
top_shrink_grow.seeds := 1
top_shrink_grow.args := +test=shrink_grow
top_shrink_grow.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_repartition_contain
top_repartition_contain.files := dv/top/tb.f
top_repartition_contain.top := tb_fer_link
top_repartition_contain.seeds := 1
top_repartition_contain.args := +test=repartition_contain
top_repartition_contain.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_resync_order
top_resync_order.files := dv/top/tb.f
top_resync_order.top := tb_fer_link
top_resync_order.seeds := 1
top_resync_order.args := +test=resync_order
top_resync_order.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_ack_lost
top_ack_lost.files := dv/top/tb.f
top_ack_lost.top := tb_fer_link
top_ack_lost.seeds := 1
top_ack_lost.args := +test=ack_lost
top_ack_lost.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_fence_wrap
top_fence_wrap.files := dv/top/tb.f
top_fence_wrap.top := tb_fer_link
top_fence_wrap.seeds := 1
top_fence_wrap.args := +test=fence_wrap
top_fence_wrap.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_quick_fence
top_quick_fence.files := dv/top/tb.f
top_quick_fence.top := tb_fer_link
top_quick_fence.seeds := 1
top_quick_fence.args := +test=quick_fence
top_quick_fence.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_reject_contain
top_reject_contain.files := dv/top/tb.f
top_reject_contain.top := tb_fer_link
top_reject_contain.seeds := 1
top_reject_contain.args := +test=reject_contain
top_reject_contain.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_grant_lost
top_grant_lost.files := dv/top/tb.f
top_grant_lost.top := tb_fer_link
top_grant_lost.seeds := 1
top_grant_lost.args := +test=grant_lost
top_grant_lost.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_announce_lost
top_announce_lost.files := dv/top/tb.f
top_announce_lost.top := tb_fer_link
top_announce_lost.seeds := 1
top_announce_lost.args := +test=announce_lost
top_announce_lost.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_resync_order_x4
top_resync_order_x4.files := dv/top/tb.f
top_resync_order_x4.top := tb_fer_link
top_resync_order_x4.seeds := 1
top_resync_order_x4.args := +test=resync_order
top_resync_order_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_ack_lost_x4
top_ack_lost_x4.files := dv/top/tb.f
top_ack_lost_x4.top := tb_fer_link
top_ack_lost_x4.seeds := 1
top_ack_lost_x4.args := +test=ack_lost
top_ack_lost_x4.params := NUM_LANES=4 SLOT_DEPTH=128

TESTS += top_health_degrade
top_health_degrade.files := dv/top/tb.f
top_health_degrade.top := tb_fer_link
top_health_degrade.seeds := 1 2
top_health_degrade.args := +test=health_degrade
top_health_degrade.params := NUM_LANES=8 SLOT_DEPTH=128

TESTS += top_random_start
top_random_start.files := dv/top/tb.f
top_random_start.top := tb_fer_link
top_random_start.seeds := 1 2
top_random_start.args := +test=traffic
top_random_start.params := NUM_LANES=8 SLOT_DEPTH=128
top_random_start.random_start := fer_link
