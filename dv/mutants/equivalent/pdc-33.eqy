[gold]
read_slang --single-unit -I gold equivalent/checks_off.svh gold/fer_pdc_pkg.sv equivalent/ram_1r1w_flops.sv gold/fer_pdc_drain.sv --top fer_pdc_drain -G DEPTH=8 -G READS=4
prep -top fer_pdc_drain

[gate]
read_slang --single-unit -I rtl equivalent/checks_off.svh rtl/fer_pdc_pkg.sv equivalent/ram_1r1w_flops.sv rtl/fer_pdc_drain.sv --top fer_pdc_drain -G DEPTH=8 -G READS=4
prep -top fer_pdc_drain

[strategy sat]
use sat
depth 10
