rtl/err/arr_err_wdog.sv
rtl/err/arr_err_quiesce.sv
rtl/err/arr_err.sv
rtl/err/arr_err_checker.sv
