TESTS += pdc_drain pdc_drain_64 pdc_drain_192 pdc_drain_256
$(foreach test,pdc_drain pdc_drain_64 pdc_drain_192 pdc_drain_256,\
  $(eval $(test).files := dv/unit/pdc_drain/tb.f)\
  $(eval $(test).list := fer_pdc.f)\
  $(eval $(test).top := tb_pdc_drain)\
  $(eval $(test).seeds := 1 2 3))
pdc_drain_64.params := DEPTH=64 READS=8
pdc_drain_192.params := DEPTH=192
pdc_drain_256.params := DEPTH=256 READS=64
