rtl/sched/arr_sched_pkg.sv
rtl/sched/arr_sched_decode.sv
rtl/sched/arr_sched_queue.sv
rtl/sched/arr_sched_queue_checker.sv
rtl/sched/arr_sched_free_list.sv
rtl/sched/arr_sched_job_table.sv
rtl/sched/arr_sched_reorder.sv
rtl/sched/arr_sched_reorder_checker.sv
rtl/sched/arr_sched_cq_writer.sv
rtl/sched/arr_sched_cq_writer_checker.sv
rtl/sched/arr_sched_wdog.sv
rtl/sched/arr_sched_wdog_checker.sv
rtl/sched/arr_sched.sv
rtl/sched/arr_sched_checker.sv
