TESTS += ram
ram.files := dv/unit/ram/ram.f
ram.top := fer_ram_1r1w_tb
ram.seeds := 1 2

TESTS += ram_behavioural
ram_behavioural.files := dv/unit/ram/ram.f
ram_behavioural.top := fer_ram_1r1w_tb
ram_behavioural.seeds := 1
ram_behavioural.defines := FER_RAM_BEHAVIOURAL
