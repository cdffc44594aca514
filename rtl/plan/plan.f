jh_plan_bank.sv
jh_plan.sv
jh_plan_checker.sv
