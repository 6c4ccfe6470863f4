# MESSAGE UNIT TESTS

MSG_TESTS   := msg_offsets msg_skip msg_cancel msg_malformed msg_overflow msg_short msg_lanes \
               msg_side msg_quiesce msg_reset msg_latency msg_latency_solo msg_divert \
               msg_follow msg_follow_clear msg_follow_reset msg_quiesce_check
MSG_BUILD   := $(BUILD)/msg
MSG_DIR     := dv/unit/msg
MSG_SRC     := rtl/common/hfh_fifo.v rtl/common/hfh_skid.v rtl/common/hfh_ram_1r1w.v \
               rtl/common/hfh_onehot.v \
               $(shell cat rtl/msg/hfh_msg.f)
MSG_CHK     := dv/checkers/hfh_axis_chk.sv dv/checkers/hfh_fifo_chk.sv \
               dv/checkers/hfh_ram_chk.sv dv/checkers/hfh_msg_chk.sv
MSG_PY      := $(MSG_DIR)/msg_gen.py $(MSG_DIR)/msg_model.py $(MSG_DIR)/msg_check.py
MSG_SIM     := $(MSG_BUILD)/obj/Vtb_msg
MSG_SEED    := 7
MSG_TIMEOUT := 600

TESTS += $(MSG_TESTS)

# One simulator for every test. A failed build leaves no binary, so each test writes FAIL.
$(MSG_BUILD)/build.stamp: $(MSG_SRC) $(MSG_CHK) $(MSG_DIR)/tb_msg.sv $(MSG_DIR)/unit.mk
	@mkdir -p $(MSG_BUILD); rm -f $(MSG_SIM); \
	if $(VERILATOR) $(VFLAGS_SIM) --top-module tb_msg --Mdir $(MSG_BUILD)/obj -o Vtb_msg \
	     $(MSG_SRC) $(MSG_CHK) $(MSG_DIR)/tb_msg.sv > $(MSG_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(MSG_SIM); echo "msg: build failed, see $(MSG_BUILD)/build.log"; \
	fi

$(addprefix $(RES)/,$(addsuffix .res,$(MSG_TESTS))): $(RES)/%.res: $(MSG_BUILD)/build.stamp $(MSG_PY)
	@dir=$(MSG_BUILD)/$*; sim=$(MSG_SIM); rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $$sim ]; then \
	  echo "FAIL build error, see $(MSG_BUILD)/build.log" > $@; \
	elif ! $(PYTHON) -B $(MSG_DIR)/msg_gen.py --test $* --seed $(MSG_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(MSG_TIMEOUT) $$sim $(VRUN_ARGS) +verilator+seed+$(MSG_SEED) \
	    +seed=$(MSG_SEED) +dir=$$dir > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  elif $(PYTHON) -B $(MSG_DIR)/msg_check.py --dir $$dir > $$dir/check.log 2>&1 && \
	       [ -s $$dir/verdict.txt ]; then \
	    cp $$dir/verdict.txt $@; \
	  else \
	    echo "FAIL checker did not run, see $$dir/check.log" > $@; \
	  fi; \
	fi; \
	head -1 $@ | sed 's/^/$*: /'
