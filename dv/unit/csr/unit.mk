TESTS += csr
csr.files := dv/unit/csr/tb.f
csr.top := tb_csr
csr.seeds := 1 2 3

TESTS += csr_4x64
csr_4x64.files := dv/unit/csr/tb.f
csr_4x64.top := tb_csr
csr_4x64.seeds := 1
csr_4x64.params := NUM_LANES=4 SLOT_DEPTH=64
