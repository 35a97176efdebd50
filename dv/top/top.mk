# one top-level test a line: name, test, seeds, lanes, slots
define top_test
TESTS += $(1)
$(1).files := dv/top/tb.f
$(1).top := tb_fer_link
$(1).seeds := $(3)
$(1).args := +test=$(2)
$(1).params := NUM_LANES=$(4) SLOT_DEPTH=$(5)
endef

$(eval $(call top_test,top_bringup,bringup,1 2,8,128))
$(eval $(call top_test,top_bringup_x4,bringup,1,4,128))
$(eval $(call top_test,top_traffic,traffic,1 2,8,128))
$(eval $(call top_test,top_traffic_x4,traffic,1,4,128))
$(eval $(call top_test,top_traffic_d64,traffic,1,8,64))
$(eval $(call top_test,top_traffic_d192,traffic,1,8,192))
$(eval $(call top_test,top_traffic_d256,traffic,1,8,256))
$(eval $(call top_test,top_skew,skew,1,8,128))
$(eval $(call top_test,top_burst,burst,1,8,128))
$(eval $(call top_test,top_burst_x4,burst,1,4,128))
$(eval $(call top_test,top_latency,latency,1,8,128))
$(eval $(call top_test,top_latency_x4,latency,1,4,128))
$(eval $(call top_test,top_throughput,throughput,1,8,128))
$(eval $(call top_test,top_throughput_d64,throughput,1,8,64))
$(eval $(call top_test,top_contain_crc,contain_crc,1 2,8,128))
$(eval $(call top_test,top_contain_crc_x4,contain_crc,1,4,128))
$(eval $(call top_test,top_contain_sequence,contain_sequence,1,8,128))
$(eval $(call top_test,top_contain_protocol,contain_protocol,1,8,128))
$(eval $(call top_test,top_uncorrectable,uncorrectable,1,8,128))
$(eval $(call top_test,top_host_viral,host_viral,1,8,128))
$(eval $(call top_test,top_credit_loss,credit_loss,1,8,128))
$(eval $(call top_test,top_soft_contain,soft_contain,1,8,128))
$(eval $(call top_test,top_reset,reset,1 2,8,128))
$(eval $(call top_test,top_flush_stall,flush_stall,1,8,128))
$(eval $(call top_test,top_degrade,degrade,1 2,8,128))
$(eval $(call top_test,top_remap,remap,1,8,128))
$(eval $(call top_test,top_viral_sweep,viral_sweep,1,8,128))
$(eval $(call top_test,top_viral_sweep_x4,viral_sweep,1,4,128))
$(eval $(call top_test,top_sw_switch,sw_switch,1 2,8,128))
$(eval $(call top_test,top_both_request,both_request,1,8,128))
$(eval $(call top_test,top_switch_uncorrectable,switch_uncorrectable,1 2,8,128))
$(eval $(call top_test,top_new_map_burst,new_map_burst,1,8,128))
$(eval $(call top_test,top_recovery,recovery,1,8,128))
$(eval $(call top_test,top_recovery_x4,recovery_x4,1,8,128))
$(eval $(call top_test,top_standby_skew,standby_skew,1,8,128))
$(eval $(call top_test,top_shrink_full,shrink_full,1,8,128))
$(eval $(call top_test,top_shrink_full_x4,shrink_full,1,4,128))
$(eval $(call top_test,top_shrink_grow,shrink_grow,1,8,128))
$(eval $(call top_test,top_repartition_contain,repartition_contain,1,8,128))
$(eval $(call top_test,top_resync_order,resync_order,1,8,128))
$(eval $(call top_test,top_ack_lost,ack_lost,1,8,128))
$(eval $(call top_test,top_fence_wrap,fence_wrap,1,8,128))
$(eval $(call top_test,top_quick_fence,quick_fence,1,8,128))
$(eval $(call top_test,top_reject_contain,reject_contain,1,8,128))
$(eval $(call top_test,top_grant_lost,grant_lost,1,8,128))
$(eval $(call top_test,top_announce_lost,announce_lost,1,8,128))
$(eval $(call top_test,top_resync_order_x4,resync_order,1,4,128))
$(eval $(call top_test,top_ack_lost_x4,ack_lost,1,4,128))
$(eval $(call top_test,top_health_degrade,health_degrade,1 2,8,128))
$(eval $(call top_test,top_reset_known,reset_known,1 2,8,128))
$(eval $(call top_test,top_random_start,traffic,1 2,8,128))
top_random_start.random_start := fer_link
$(eval $(call top_test,top_order_long_stall,order_long_stall,1,8,128))
$(eval $(call top_test,top_fence_long_wait,fence_long_wait,1,8,128))
$(eval $(call top_test,top_valid_stuck_active,valid_stuck_active,1 2,8,128))
$(eval $(call top_test,top_valid_stuck_active_x4,valid_stuck_active,1,4,128))
$(eval $(call top_test,top_valid_stuck_standby,valid_stuck_standby,1,8,128))
$(eval $(call top_test,top_switch_window,switch_window,1 2,8,128))
$(eval $(call top_test,top_valid_stuck_adopt,valid_stuck_adopt,1,8,128))
$(eval $(call top_test,top_restart_before_leaving,restart_before_leaving,1,8,128))
$(eval $(call top_test,top_clean_past_stop,clean_past_stop,1,8,128))
$(eval $(call top_test,top_unaligned_switch,unaligned_switch,1,8,128))
$(eval $(call top_test,top_free_at_boundary,free_at_boundary,1,8,128))
$(eval $(call top_test,top_sync_nop_lost,sync_nop_lost,1,8,128))
$(eval $(call top_test,top_sync_nop_lost_x4,sync_nop_lost,1,4,128))
$(eval $(call top_test,top_sync_payload_lost,sync_payload_lost,1,8,128))
$(eval $(call top_test,top_sync_payload_lost_x4,sync_payload_lost,1,4,128))
$(eval $(call top_test,top_sync_both_lost,sync_both_lost,1,8,128))
$(eval $(call top_test,top_sync_both_lost_x4,sync_both_lost,1,4,128))
$(eval $(call top_test,top_sync_restart_trigger,sync_restart_trigger,1,8,128))
$(eval $(call top_test,top_sync_restart_trigger_x4,sync_restart_trigger,1,4,128))
$(eval $(call top_test,top_sync_restart_repeated,sync_restart_repeated,1,8,128))
$(eval $(call top_test,top_sync_restart_repeated_x4,sync_restart_repeated,1,4,128))
$(eval $(call top_test,top_contain_sw_on_control,contain_sw_on_control,1,8,128))
$(eval $(call top_test,top_contain_lock_on_control,contain_lock_on_control,1,8,128))
# bring-up with lanes dead or silent from reset, masks of lanes in hex
$(eval $(call top_test,top_bring_dead_rx0,bring_dead,1,8,128))
top_bring_dead_rx0.args += +dead_rx=01
$(eval $(call top_test,top_bring_dead_rx3,bring_dead,1,8,128))
top_bring_dead_rx3.args += +dead_rx=08
$(eval $(call top_test,top_bring_dead_rx7,bring_dead,1,8,128))
top_bring_dead_rx7.args += +dead_rx=80
$(eval $(call top_test,top_bring_silent_rx3,bring_dead,1,8,128))
top_bring_silent_rx3.args += +silent_rx=08
$(eval $(call top_test,top_bring_dead_tx5,bring_dead,1,8,128))
top_bring_dead_tx5.args += +dead_tx=20
$(eval $(call top_test,top_bring_dead_both,bring_dead,1,8,128))
top_bring_dead_both.args += +dead_rx=04 +dead_tx=40
$(eval $(call top_test,top_bring_slip_rx4,bring_slip,1,8,128))
top_bring_slip_rx4.args += +slip_rx=10
$(eval $(call top_test,top_bring_slip_dead,bring_slip,1,8,128))
top_bring_slip_dead.args += +dead_rx=08 +slip_rx=10
$(eval $(call top_test,top_slip_active,slip_active,1,8,128))
# Lanes toward the block that lose block lock for 3 words right after every
# second marker, so that they lock between drops, for good or for 10 markers.
FLAP_AFTER_LOCK := +flap_every=2 +flap_offset=1 +flap_words=3
$(eval $(call top_test,top_bring_flap_rx0,bring_flap,1,8,128))
top_bring_flap_rx0.args += +flap_rx=01 $(FLAP_AFTER_LOCK)
$(eval $(call top_test,top_bring_flap_rx5,bring_flap,1,8,128))
top_bring_flap_rx5.args += +flap_rx=20 $(FLAP_AFTER_LOCK)
$(eval $(call top_test,top_bring_flap_x4,bring_flap,1,4,128))
top_bring_flap_x4.args += +flap_rx=04 $(FLAP_AFTER_LOCK)
$(eval $(call top_test,top_bring_flap_dead,bring_flap,1,8,128))
top_bring_flap_dead.args += +dead_rx=08 +flap_rx=02 $(FLAP_AFTER_LOCK)
$(eval $(call top_test,top_bring_flap_settle,bring_flap,1,8,128))
top_bring_flap_settle.args += +flap_rx=10 +flap_markers=10 $(FLAP_AFTER_LOCK)
# the same lane dropping lock before every marker, which it never holds
$(eval $(call top_test,top_bring_flap_before_rx3,bring_flap,1,8,128))
top_bring_flap_before_rx3.args += +flap_rx=08
# An active lane toward the block that starts to flap under traffic, with the
# lock drop after every second marker or before every marker. The first needs
# a recovery delay above the 548 cycles a relock takes at x8.
$(eval $(call top_test,top_flap_active,flap_active,1,8,128))
top_flap_active.args += $(FLAP_AFTER_LOCK) +recovery_delay=1000
$(eval $(call top_test,top_flap_active_each,flap_active,1,8,128))
# the drop after every third marker, so that the lane is read for a period
# between drops and the link comes back on x8 before the remap
$(eval $(call top_test,top_flap_active_third,flap_active,1,8,128))
top_flap_active_third.args += +flap_every=3 +flap_offset=1 +flap_words=3
$(eval $(call top_test,top_bring_slip_tx5,bring_dead,1,8,128))
top_bring_slip_tx5.args += +slip_tx=20
$(eval $(call top_test,top_slip_active_tx,slip_active_tx,1,8,128))
$(eval $(call top_test,top_sync_short,sync_short,1,8,128))
$(eval $(call top_test,top_lost_announced,lost_announced,1,8,128))
$(eval $(call top_test,top_bring_no_recovery,bring_no_recovery,1,8,128))
top_bring_no_recovery.args += +dead_rx=08
$(eval $(call top_test,top_bring_die_drain,bring_die_drain,1,8,128))
$(eval $(call top_test,top_bring_die_adopt,bring_die_adopt,1,8,128))
$(eval $(call top_test,top_bring_short,bring_short,1,8,128))
top_bring_short.args += +dead_rx=76
$(eval $(call top_test,top_bring_short_x4,bring_short,1,4,128))
top_bring_short_x4.args += +dead_rx=04
$(eval $(call top_test,top_bring_short_tx,bring_short_tx,1,8,128))
top_bring_short_tx.args += +dead_tx=76
# reset of the block alone with the host on 0x0f and lane 2 dead toward the
# block, one test for each data word of the host's marker period at which the
# reset ends (2 gave the longest bring-up of a sweep of the period)
BLOCK_RESET_PHASES := 0 2 64 128 192 256 320 384 448
$(foreach p,$(BLOCK_RESET_PHASES),$(eval $(call top_test,top_bring_block_reset_$(p),bring_block_reset,1,8,128)))
$(foreach p,$(BLOCK_RESET_PHASES),$(eval top_bring_block_reset_$(p).args += +reset_phase=$(p)))
# the same with the host on x8
BLOCK_RESET_X8_PHASES := 0 2 64 128 192
$(foreach p,$(BLOCK_RESET_X8_PHASES),$(eval $(call top_test,top_bring_block_reset_x8_$(p),bring_block_reset,1,8,128)))
$(foreach p,$(BLOCK_RESET_X8_PHASES),$(eval top_bring_block_reset_x8_$(p).args += +reset_phase=$(p) +host_map=ff))
$(eval $(call top_test,top_switch_dropped,switch_dropped,1,8,128))
$(eval $(call top_test,top_marker_pair,marker_pair,1 2,8,128))
$(eval $(call top_test,top_random_mix,random_mix,3 4 6 7 8 9,8,128))
$(eval $(call top_test,top_random_mix_x4,random_mix,1 2 3 4,4,128))
$(eval $(call top_test,top_random_mix_d64,random_mix,1 2 3 4 5,8,64))
# seeds of the random mix that failed in one of the simulators, each kept as a test of its own
$(eval $(call top_test,top_random_switch_busy,random_mix,1,8,128))
$(eval $(call top_test,top_random_switch_stuck,random_mix,12,8,128))
$(eval $(call top_test,top_random_window_reject,random_mix,30,8,128))
$(eval $(call top_test,top_random_window_request,random_mix,107,8,128))
$(eval $(call top_test,top_random_module_seq,random_mix,2,8,128))
$(eval $(call top_test,top_random_credit_excess,random_mix,127,8,128))
$(eval $(call top_test,top_random_window_verilator,random_mix,5,8,128))
# switches and lane-health bursts only
$(eval $(call top_test,top_random_marker_burst,random_mix,6,8,128))
top_random_marker_burst.args += +mix_events=100f000 +mix_cycles=30000
# seeds of make regress with bursts on markers that failed, one test for each cause
$(eval $(call top_test,top_random_host_marker,random_mix,1 3 33 118 161 182,8,128))
$(eval $(call top_test,top_random_host_marker_d64,random_mix,1 3 33,8,64))
$(eval $(call top_test,top_random_flit_zero,random_mix,175,8,128))
$(eval $(call top_test,top_random_limit_timing,random_mix,79 96 138 155 171 183 185,8,128))
$(eval $(call top_test,top_random_growth_returns,random_mix,184,8,128))
$(eval $(call top_test,top_random_owned_x4,random_mix,25,4,128))
# a seed of make regress SIM=verilator whose run leaves a block flit the model cannot place
$(eval $(call top_test,top_random_unplaced,random_mix,58,8,128))
# a seed of make regress REGRESS_FIRST=201 whose host restarted after holding a cold message
$(eval $(call top_test,top_random_cold_poison,random_mix,244,8,128))
# a seed of make regress SIM=verilator whose block reader waited on a lane of a new map
$(eval $(call top_test,top_random_reader_wait,random_mix,343,8,128))
# seeds of make regress REGRESS_BUILD=8x64 whose model held flits past the
# transmit history, and whose block kept a grant the host had dropped
$(eval $(call top_test,top_random_hold_reach_d64,random_mix,30,8,64))
$(eval $(call top_test,top_random_grant_recovery_d64,random_mix,97,8,64))

# The random mix over many seeds, outside CI, lists every failing seed:
# make regress REGRESS_FIRST=1 REGRESS_SEEDS=200 REGRESS_BUILD=8x128
REGRESS_FIRST ?= 1
REGRESS_SEEDS ?= 200
REGRESS_BUILD ?= 8x128
ifneq ($(filter regress,$(MAKECMDGOALS)),)
$(eval $(call top_test,top_random_sweep_$(REGRESS_BUILD),random_mix,$(shell seq $(REGRESS_FIRST) $$(($(REGRESS_FIRST) + $(REGRESS_SEEDS) - 1))),$(call lanes_of,$(REGRESS_BUILD)),$(call slots_of,$(REGRESS_BUILD))))
endif

.PHONY: regress
regress: $$(foreach s,$$(top_random_sweep_$(REGRESS_BUILD).seeds),$$(RUN_DIR)/top_random_sweep_$(REGRESS_BUILD)/$$(s)/status)
	@failed=0; \
	for seed in $(top_random_sweep_$(REGRESS_BUILD).seeds); do \
	  result=$$(cat $(RUN_DIR)/top_random_sweep_$(REGRESS_BUILD)/$$seed/status 2>/dev/null || echo missing); \
	  if [ "$$result" != pass ]; then failed=$$((failed + 1)); \
	    echo "FAIL seed $$seed ($$result), see $(RUN_DIR)/top_random_sweep_$(REGRESS_BUILD)/$$seed"; fi; \
	done; \
	echo "$$failed of $(words $(top_random_sweep_$(REGRESS_BUILD).seeds)) seeds failed on $(REGRESS_BUILD)"; \
	for seed in $(top_random_sweep_$(REGRESS_BUILD).seeds); do \
	  log=$(RUN_DIR)/top_random_sweep_$(REGRESS_BUILD)/$$seed/sim.log; [ ! -f $$log ] || cat $$log; \
	done | awk '/^COVER / { bin = $$2 " " $$3 " " $$4; \
	  hits[bin] += $$5 } END { for (bin in hits) if (hits[bin] == 0) { print "HOLE " bin; holes++ } \
	  print holes + 0 " of " length(hits) " event, state and width bins never hit" }' \
	  > $(RUN_DIR)/top_random_sweep_$(REGRESS_BUILD)/holes.txt; tail -1 $(RUN_DIR)/top_random_sweep_$(REGRESS_BUILD)/holes.txt; \
	[ $$failed -eq 0 ]
