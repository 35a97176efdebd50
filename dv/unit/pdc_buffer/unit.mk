TESTS += pdc_buffer_64 pdc_buffer_128 pdc_buffer_192
$(foreach depth,64 128 192,\
  $(eval pdc_buffer_$(depth).files := dv/unit/pdc_buffer/tb.f)\
  $(eval pdc_buffer_$(depth).list := fer_pdc.f)\
  $(eval pdc_buffer_$(depth).top := tb_pdc_buffer)\
  $(eval pdc_buffer_$(depth).seeds := 1 2 3)\
  $(eval pdc_buffer_$(depth).params := DEPTH=$(depth)))
