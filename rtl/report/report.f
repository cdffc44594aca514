jh_report_fifo.sv
jh_report_order.sv
jh_report.sv
jh_report_checker.sv
