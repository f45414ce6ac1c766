# Stress cases where several specified mechanisms meet (dv/tests/make_stress_cases.py writes them)

STRESS_SMALL := small_stress_stall small_stress_writes small_stress_strobes small_stress_mixed small_stress_runs small_stress_timeline small_stress_coincide small_stress_status small_stress_alarm
STRESS_LARGE := large_stress_stall large_stress_writes large_stress_strobes large_stress_mixed large_stress_runs large_stress_timeline large_stress_coincide large_stress_status large_stress_alarm

$(foreach case,$(STRESS_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(STRESS_LARGE),$(eval $(call TOP_TEST,$(case),large)))

# Sink stall windows placed beat by beat against the entry cycles, and a reset in a stall window
STALL_EDGE_SMALL := small_stall_edges small_stall_reset
STALL_EDGE_LARGE := large_stall_edges large_stall_reset

$(foreach case,$(STALL_EDGE_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(STALL_EDGE_LARGE),$(eval $(call TOP_TEST,$(case),large)))
