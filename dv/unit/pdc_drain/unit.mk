TESTS += pdc_drain pdc_drain_64 pdc_drain_192 pdc_drain_256
$(foreach test,pdc_drain pdc_drain_64 pdc_drain_192 pdc_drain_256,\
  $(eval $(test).files := dv/unit/pdc_drain/tb.f)\
  $(eval $(test).list := fer_pdc.f)\
  $(eval $(test).top := tb_pdc_drain)\
  $(eval $(test).seeds := 1 2 3))
pdc_drain_64.params := DEPTH=64 READS=8
pdc_drain_192.params := DEPTH=192
pdc_drain_256.params := DEPTH=256 READS=64

# directed cases of the retry reserve, the power-fail line count, the retry
# count, a read miss without room at the media and the loads around a halt
PDC_DRAIN_CASES := reserve lines retry_count miss_room halt_load
$(foreach case,$(PDC_DRAIN_CASES),\
  $(eval TESTS += pdc_drain_$(case) pdc_drain_$(case)_64)\
  $(foreach test,pdc_drain_$(case) pdc_drain_$(case)_64,\
    $(eval $(test).files := dv/unit/pdc_drain/tb.f)\
    $(eval $(test).list := fer_pdc.f)\
    $(eval $(test).top := tb_pdc_drain)\
    $(eval $(test).seeds := 1)\
    $(eval $(test).args := +case=$(case)))\
  $(eval pdc_drain_$(case)_64.params := DEPTH=64 READS=8))
