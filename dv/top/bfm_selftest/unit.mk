TESTS += bfm_loop
bfm_loop.files := dv/top/bfm_selftest/bfm_selftest.f
bfm_loop.top := fer_bfm_loop_tb
bfm_loop.seeds := 1 2
bfm_loop.args := +code_check=dv/top/bfm_selftest/check_code.py

TESTS += bfm_loop_x4
bfm_loop_x4.files := dv/top/bfm_selftest/bfm_selftest.f
bfm_loop_x4.top := fer_bfm_loop_tb
bfm_loop_x4.seeds := 1 2
bfm_loop_x4.params := NUM_LANES=4
bfm_loop_x4.args := +code_check=dv/top/bfm_selftest/check_code.py
