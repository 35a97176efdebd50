TESTS += rx_check
rx_check.files := dv/unit/rx/tb.f
rx_check.top := tb_rx_check
rx_check.seeds := 1 2 3

TESTS += rx_unpack_64 rx_unpack_128 rx_unpack_192 rx_unpack_256
$(foreach depth,64 128 192 256,\
  $(eval rx_unpack_$(depth).files := dv/unit/rx/tb.f)\
  $(eval rx_unpack_$(depth).top := tb_rx_unpack)\
  $(eval rx_unpack_$(depth).seeds := 1 2 3)\
  $(eval rx_unpack_$(depth).params := SLOT_DEPTH=$(depth)))
