TESTS += pdc_read pdc_read_8 pdc_read_64
$(foreach test,pdc_read pdc_read_8 pdc_read_64,\
  $(eval $(test).files := dv/unit/pdc_read/tb.f)\
  $(eval $(test).list := fer_pdc.f)\
  $(eval $(test).top := tb_pdc_read)\
  $(eval $(test).seeds := 1 2))
pdc_read_8.params := READS=8 DEPTH=64
pdc_read_64.params := READS=64 DEPTH=256
