dv/unit/model/jh_model_check_tb.sv
