jh_plan_bank.sv
jh_plan.sv
