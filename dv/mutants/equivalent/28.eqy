[gold]
read_slang --single-unit -I gold equivalent/checks_off.svh gold/fer_pkg.sv gold/fer_reconfig_sched.sv --top fer_reconfig_sched
prep -top fer_reconfig_sched

[gate]
read_slang --single-unit -I rtl equivalent/checks_off.svh rtl/fer_pkg.sv rtl/fer_reconfig_sched.sv --top fer_reconfig_sched
prep -top fer_reconfig_sched

[strategy sat]
use sat
depth 10
