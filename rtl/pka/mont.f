rtl/common/arr_pkg.sv
rtl/common/arr_ram_1r1w_tiled.sv
rtl/common/arr_ram_1r1w.sv
rtl/pka/arr_pka_pkg.sv
rtl/pka/arr_pka_mul64.sv
rtl/pka/arr_pka_mont_column.sv
rtl/pka/arr_pka_mont.sv
