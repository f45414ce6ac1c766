# Event unit, record FIFO and RAM mapping tests

EVENT_CHECKERS = rtl/brk_event_checker.sv rtl/brk_fifo_checker.sv

TESTS += event_small event_large

test-event_small test-event_large: test-event_%:
	$(SIM) -f rtl/brk_$*.f $(EVENT_CHECKERS) dv/unit/event/tb_event.sv --top tb_event --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_event)

# RAM wrappers and FIFO at the design's sizes, behavioural and macro-mapped
TESTS += mem mem_macros

MEM_FILES = rtl/brk_ram_1p.v rtl/brk_ram_1r1w.v rtl/brk_fifo.v rtl/brk_fifo_checker.sv dv/unit/event/tb_mem.sv

test-mem:
	$(SIM) +incdir+rtl $(MEM_FILES) --top tb_mem --seed $(SEED)

test-mem_macros:
	$(SIM) +incdir+rtl $(call SIM_DEFINE,BRK_MACROS) -f syn/models/macros.f $(MEM_FILES) --top tb_mem --seed $(SEED)
