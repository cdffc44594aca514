jh_plan_pkg.sv
jh_plan_bank.sv
jh_plan_store.sv
jh_plan_walk.sv
jh_plan_arm.sv
jh_plan_release.sv
jh_plan.sv
jh_plan_walk_checker.sv
jh_plan_arm_checker.sv
jh_plan_release_checker.sv
jh_plan_checker.sv
