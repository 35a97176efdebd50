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
