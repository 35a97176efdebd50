TESTS += formal_props
formal_props.files := dv/unit/formal/tb.f
formal_props.top := tb_formal_props
formal_props.seeds := 1 2 3

TESTS += pdc_formal_props
pdc_formal_props.files := dv/unit/formal/tb_pdc.f
pdc_formal_props.list := fer_pdc.f
pdc_formal_props.top := tb_pdc_formal_props
pdc_formal_props.seeds := 1 2 3
