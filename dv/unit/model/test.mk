# The model's case checks run on the modelled cases of the test list. The measurement cases
# outside it are run by make test-model-measure.
$(eval $(call sim_test,model,jh_model_check_tb,dv/unit/model/model.f,,$(PYTHON) dv/model/check_model.py --cases '$$(TESTS)'))
