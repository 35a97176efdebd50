TESTS += fec
fec.files := dv/unit/fec/tb.f
fec.top := tb_fec
fec.seeds := 1 2 3
fec.args := +vec_dir=$(BUILD)/fec
fec.pre := python3 dv/unit/fec/gen_vectors.py --out $(BUILD)/fec
