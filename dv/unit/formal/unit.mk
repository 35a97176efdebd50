TESTS += formal_props
formal_props.files := dv/unit/formal/tb.f
formal_props.top := tb_formal_props
formal_props.seeds := 1 2 3
