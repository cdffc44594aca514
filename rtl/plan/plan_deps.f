../report/jh_report_fifo.sv
