# top-level tests of the persistence-domain controller: name, test, seeds, depth
define pdc_test
TESTS += $(1)
$(1).files := dv/top/pdc/tb.f
$(1).list := fer_pdc.f
$(1).top := tb_fer_pdc
$(1).seeds := $(3)
$(1).args := +test=$(2)
$(1).params := DEPTH=$(4)
endef

PDC_TESTS :=
pdc_add = $(eval $(call pdc_test,$(1),$(2),$(3),$(4)))$(eval PDC_TESTS += $(1))

$(call pdc_add,pdc_smoke,smoke,1,128)
$(call pdc_add,pdc_smoke_d64,smoke,1,64)
$(call pdc_add,pdc_smoke_d256,smoke,1,256)
$(call pdc_add,pdc_registers,registers,1,128)
$(call pdc_add,pdc_counter_clear,counter_clear,1,128)
$(call pdc_add,pdc_irq_clear,irq_clear,1,128)
$(call pdc_add,pdc_budget_exact,budget_exact,1,128)
$(call pdc_add,pdc_pf_abort_stop,pf_abort_stop,1,128)
$(call pdc_add,pdc_pf_holdup_timing,pf_holdup_timing,1,128)
$(call pdc_add,pdc_p1_unreleased_burst,p1_unreleased_burst,1,128)
$(call pdc_add,pdc_p1_unreleased_burst_d64,p1_unreleased_burst,1,64)
$(call pdc_add,pdc_p1_unreleased_burst_d256,p1_unreleased_burst,1,256)
$(call pdc_add,pdc_p2_miss_order,p2_miss_order,1 2,128)
$(call pdc_add,pdc_p2_miss_order_d64,p2_miss_order,1,64)
$(call pdc_add,pdc_p3_supersede_ok,p3_supersede_ok,1,128)
$(call pdc_add,pdc_p3_supersede_lost,p3_supersede_lost,1,128)
$(call pdc_add,pdc_p4_retry_reserve,p4_retry_reserve,1,128)
$(call pdc_add,pdc_p5_reset_inflight,p5_reset_inflight,1 2,128)
$(call pdc_add,pdc_p6_flush_fail_all,p6_flush_fail_all,1,128)
$(call pdc_add,pdc_p7_read_after_loss,p7_read_after_loss,1,128)
$(call pdc_add,pdc_p8_discard_lookup,p8_discard_lookup,1,128)
$(call pdc_add,pdc_p9_hit_reuse,p9_hit_reuse,1,128)
$(call pdc_add,pdc_p9_hit_reuse_d64,p9_hit_reuse,1,64)
$(call pdc_add,pdc_p10_commit_lookup,p10_commit_lookup,1,128)
$(call pdc_add,pdc_p11_miss_discard,p11_miss_discard,1,128)
$(call pdc_add,pdc_p12_read_lost_inflight,p12_read_lost_inflight,1,128)
$(call pdc_add,pdc_p13_retry_offered,p13_retry_offered,1,128)
$(call pdc_add,pdc_p14_pf_at_reset,p14_pf_at_reset,1,128)
$(call pdc_add,pdc_p15_budget_short,p15_budget_short,1,128)
$(call pdc_add,pdc_retry_before_held_write,retry_before_held_write,1,128)
$(call pdc_add,pdc_same_line,same_line,1 2,128)
$(call pdc_add,pdc_same_line_d64,same_line,1,64)
$(call pdc_add,pdc_pf_compute,pf_during,1,128)
pdc_pf_compute.args += +pf_case=compute
$(call pdc_add,pdc_pf_discard,pf_during,1,128)
pdc_pf_discard.args += +pf_case=discard
$(call pdc_add,pdc_pf_retry,pf_during,1,128)
pdc_pf_retry.args += +pf_case=retry
$(call pdc_add,pdc_pf_media_stall,pf_during,1,128)
pdc_pf_media_stall.args += +pf_case=stall
$(call pdc_add,pdc_pf_rsp_stall,pf_during,1,128)
pdc_pf_rsp_stall.args += +pf_case=rsp_stall
$(call pdc_add,pdc_pf_unreleased,pf_during,1,128)
pdc_pf_unreleased.args += +pf_case=unreleased
$(call pdc_add,pdc_pf_deadline,pf_abort,1,128)
pdc_pf_deadline.args += +abort=deadline
$(call pdc_add,pdc_pf_holdup_low,pf_abort,1,128)
pdc_pf_holdup_low.args += +abort=holdup
$(call pdc_add,pdc_pf_abort_both,pf_abort,1,128)
pdc_pf_abort_both.args += +abort=both
$(call pdc_add,pdc_pf_fall,pf_fall,1,128)
$(call pdc_add,pdc_pf_software,pf_fall,1,128)
pdc_pf_software.args += +software
$(call pdc_add,pdc_budget_change,budget_change,1 2,128)
$(call pdc_add,pdc_mode_live,mode_live,1 2,128)
$(call pdc_add,pdc_budget_write_rate,budget_write_rate,1,128)
$(call pdc_add,pdc_budget_read_rate,budget_read_rate,1,128)
$(call pdc_add,pdc_budget_hit_latency,budget_hit_latency,1,128)
$(call pdc_add,pdc_budget_miss_latency,budget_miss_latency,1,128)
$(call pdc_add,pdc_budget_commit_latency,budget_commit_latency,1,128)
$(call pdc_add,pdc_budget_flush_latency,budget_flush_latency,1,128)
$(call pdc_add,pdc_budget_pf_stop,budget_pf_stop,1,128)
$(call pdc_add,pdc_budget_pf_drain_rate,budget_pf_drain_rate,1,128)
$(call pdc_add,pdc_budget_record_latency,budget_record_latency,1,128)
$(call pdc_add,pdc_energy_ledger,energy_ledger,1,128)
$(call pdc_add,pdc_flush_outstanding_limit,flush_outstanding_limit,1,128)
$(call pdc_add,pdc_flush_free_any_entry,flush_free_any_entry,1,128)
$(call pdc_add,pdc_log_first_by_decision,log_first_by_decision,1,128)
$(call pdc_add,pdc_log_clear_by_decision,log_clear_by_decision,1,128)
$(call pdc_add,pdc_media_errors_record,media_errors_record,1,128)
$(call pdc_add,pdc_retries_counted_at_issue,retries_counted_at_issue,1,128)
$(call pdc_add,pdc_drain_past_waiting_miss,drain_past_waiting_miss,1,128)
$(call pdc_add,pdc_retry_limit_write,retry_limit_write,1,128)
# power-fail sequence: retry reserve, record, aborts, counters, stop step, capacity count,
# offered retry
$(foreach t,retry_waiting record_after_loss abort_after_drain counters_record commit_wait capacity_count \
  retry_offered,\
  $(call pdc_add,pdc_pf_$(t),pf_$(t),1,128))
# the record after an acknowledge in the last stop cycle or the first two drain cycles
$(foreach a,stop_end drain_first drain_second,$(foreach o,durable lost,\
  $(call pdc_add,pdc_pf_record_ack_$(a)_$(o),pf_record_ack,1,128)\
  $(eval pdc_pf_record_ack_$(a)_$(o).args += +ack_at=$(a) $(if $(filter lost,$(o)),+lost))))
# nothing first offered after the cycle following an abort, with the port freed around it
$(foreach r,before at after late,$(call pdc_add,pdc_pf_abort_held_ready_$(r),pf_abort_held,1,128)\
  $(eval pdc_pf_abort_held_ready_$(r).args += +ready=$(r)))
$(call pdc_add,pdc_pf_abort_waiting_retry,pf_abort_waiting_retry,1,128)
# the record with a miss loaded as it falls due, and after the spent reserve's losses
$(call pdc_add,pdc_pf_record_before_waiting_miss,pf_record_before_waiting_miss,1,128)
pdc_pf_record_before_waiting_miss.params += READS=8
$(call pdc_add,pdc_pf_record_after_spent_reserve,pf_record_after_spent_reserve,1,128)
# from unknown state through a reset held for 16 cycles, also run on the netlist by make gls
$(call pdc_add,pdc_reset_known,reset_known,1 2,128)
pdc_reset_known.args += +reset_cycles=16
# PF_FILTER raised after the arming, and RECORD_ADDR written around and during a sequence
$(call pdc_add,pdc_pf_filter_raised,pf_filter_raised,1,128)
$(call pdc_add,pdc_pf_record_addr_write,pf_record_addr_write,1,128)
# counterexamples of the protocol models, one test for each
$(foreach c,released_only supersede_when_younger_issued supersede_only_if_issued fail_all_waiting \
  discard_fails_flushes discard_clamps_marks protect_within_capacity pf_retry_cap \
  unprotected_in_power_fail pf_over_capacity_waits miss_mark discard_quiet commit_copies_updated \
  hit_hold clamp_intake_marks,\
  $(call pdc_add,pdc_cex_$(c),cex_$(c),1,128))
$(call pdc_add,pdc_random,random,1 2 3 4,128)
$(call pdc_add,pdc_random_d64,random,1 2 3,64)
# seed 105 of the 64-entry sweep resets the block with a retry decided and not yet issued
$(call pdc_add,pdc_random_seed105_d64,random,105,64)
$(call pdc_add,pdc_random_d256,random,1 2,256)
# seed 794 of the 256-entry sweep accepts flushes after a write is lost through its
# superseding successor and before the model settles that loss
$(call pdc_add,pdc_random_seed794_d256,random,794,256)
# seed 19 of the 128-entry sweep and seed 5 of the 256-entry sweep offer a line past the capacity
# of a power failure right after an earlier write is lost with no younger write issued
$(call pdc_add,pdc_random_seed19_d128,random,19,128)
$(call pdc_add,pdc_random_seed5_d256,random,5,256)
# the random test with deadline and hold-up low aborts of its power failures
$(call pdc_add,pdc_random_abort,random,1 2 3,128)
$(call pdc_add,pdc_random_abort_d64,random,1 2,64)
$(call pdc_add,pdc_random_abort_d256,random,1 2,256)
# seed 4 of the 128-entry abort sweep, a hold-up low abort in the stop step with
# acknowledges in the abort cycle and the two before it
$(call pdc_add,pdc_random_abort_seed4_d128,random,4,128)
$(foreach t,pdc_random_abort pdc_random_abort_d64 pdc_random_abort_d256 pdc_random_abort_seed4_d128,\
  $(eval $(t).args += +abort_mix))

# The random test over many seeds, outside CI, lists every failing seed:
# make pdc-regress PDC_REGRESS_FIRST=1 PDC_REGRESS_SEEDS=100 PDC_REGRESS_DEPTH=128
PDC_REGRESS_FIRST ?= 1
PDC_REGRESS_SEEDS ?= 50
PDC_REGRESS_DEPTH ?= 128
ifneq ($(filter pdc-regress,$(MAKECMDGOALS)),)
$(eval $(call pdc_test,pdc_random_sweep_d$(PDC_REGRESS_DEPTH),random,$(shell seq $(PDC_REGRESS_FIRST) $$(($(PDC_REGRESS_FIRST) + $(PDC_REGRESS_SEEDS) - 1))),$(PDC_REGRESS_DEPTH)))
endif
PDC_SWEEP = pdc_random_sweep_d$(PDC_REGRESS_DEPTH)

.PHONY: pdc-test pdc-regress
# every controller test in the current simulator
pdc-test:
	@$(MAKE) --no-print-directory test TESTS_ONLY="$(PDC_TESTS)"

pdc-regress: $$(foreach s,$$($$(PDC_SWEEP).seeds),$$(RUN_DIR)/$$(PDC_SWEEP)/$$(s)/status)
	@failed=0; \
	for seed in $($(PDC_SWEEP).seeds); do \
	  result=$$(cat $(RUN_DIR)/$(PDC_SWEEP)/$$seed/status 2>/dev/null || echo missing); \
	  if [ "$$result" != pass ]; then failed=$$((failed + 1)); \
	    echo "FAIL seed $$seed ($$result), see $(RUN_DIR)/$(PDC_SWEEP)/$$seed"; fi; \
	done; \
	echo "$$failed of $(words $($(PDC_SWEEP).seeds)) seeds failed with DEPTH $(PDC_REGRESS_DEPTH)"; \
	[ $$failed -eq 0 ]
