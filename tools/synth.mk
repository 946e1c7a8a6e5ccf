# Synthesis commands, included by syn/synth.mk

SYNTH_RUN := tools/synth.sh

# Synthesize one top and write its netlist and reports into a folder
# $(call synth_run,TOP,BUILD,OUT_DIR,SDC,FILE_LIST,LIBERTY_FILES,LEF_FILES,DONT_USE_PATTERNS,THREADS)
# LEF_FILES begins with the technology LEF.
synth_run = SYNTH_TOOL=$(SYNTH_TOOL) $(SYNTH_RUN) $(3) -top $(1) -build $(2) -sdc $(4) \
  -filelist $(5) $(addprefix -lib ,$(6)) $(addprefix -lef ,$(7)) \
  $(foreach pattern,$(8),-dont_use '$(pattern)') -threads $(9)
