# Team tool commands, included by the Makefile

# One cocotb module on the simulator (Poppy), judged from its results file
COCOTB_RUN := python3 tools/run_cocotb.py

# Synthesis front end (gatesyn): refuses latches, combinational loops and
# undriven or multiply driven nets. The macro models are read as trusted
# files and kept as black boxes, as synthesis keeps the macros.
ELAB_MACRO_MODELS := $(addprefix rtl/macro_models/,$(shell sed -e 's://.*::' rtl/macro_models/models.f))
ELAB_CHECK := gatesyn lint --rules chip --no-latches \
  $(addprefix --ours ,$(ELAB_MACRO_MODELS)) \
  $(addprefix --blackbox ,$(basename $(notdir $(ELAB_MACRO_MODELS))))

# $(call elab_check,TOP,SOURCE ARGUMENTS)
elab_check = $(ELAB_CHECK) --top $(1) $(2)
