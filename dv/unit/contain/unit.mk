TESTS += contain
contain.files := dv/unit/contain/tb.f
contain.top := tb_contain
contain.seeds := 1 2 3
