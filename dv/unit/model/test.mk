$(eval $(call sim_test,model,jh_model_check_tb,dv/unit/model/model.f,,$(PYTHON) dv/model/check_model.py))
