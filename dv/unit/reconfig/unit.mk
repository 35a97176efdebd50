TESTS += reconfig reconfig_x4
reconfig.files := dv/unit/reconfig/tb.f
reconfig.top := tb_reconfig
reconfig.seeds := 1 2 3
reconfig_x4.files := dv/unit/reconfig/tb.f
reconfig_x4.top := tb_reconfig
reconfig_x4.seeds := 1 2
reconfig_x4.params := NUM_LANES=4

TESTS += reconfig_flap reconfig_flap_x4
reconfig_flap.files := dv/unit/reconfig/tb.f
reconfig_flap.top := tb_reconfig
reconfig_flap.seeds := 1 2 3
reconfig_flap.args := +scenario=flap
reconfig_flap_x4.files := dv/unit/reconfig/tb.f
reconfig_flap_x4.top := tb_reconfig
reconfig_flap_x4.seeds := 1 2
reconfig_flap_x4.params := NUM_LANES=4
reconfig_flap_x4.args := +scenario=flap

TESTS += reconfig_flap_active reconfig_flap_active_x4
reconfig_flap_active.files := dv/unit/reconfig/tb.f
reconfig_flap_active.top := tb_reconfig
reconfig_flap_active.seeds := 1 2 3
reconfig_flap_active.args := +scenario=flap_active
reconfig_flap_active_x4.files := dv/unit/reconfig/tb.f
reconfig_flap_active_x4.top := tb_reconfig
reconfig_flap_active_x4.seeds := 1 2
reconfig_flap_active_x4.params := NUM_LANES=4
reconfig_flap_active_x4.args := +scenario=flap_active
