# Event unit, record FIFO and RAM mapping tests

EVENT_CHECKERS = rtl/brk_event_checker.sv rtl/brk_fifo_checker.sv

TESTS += event_small event_large

test-event_small test-event_large: test-event_%:
	$(SIM) -f rtl/brk_$*.f $(EVENT_CHECKERS) dv/unit/event/tb_event.sv --top tb_event --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_event)
