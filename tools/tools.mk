# ============================================================================
# tools.mk : team tool commands used by the Makefile
# ============================================================================

# ============================================================================
# Simulator
# ============================================================================
# Templates filled in per test by the test and mutant runners. The runners
# start one test a core, so each simulation keeps to one thread: the
# simulator's default threads took about 1.8 times the processor time for
# the same tests in CI.
SIM_THREADS   = --threads 1 --build-threads 1
SIM_RUN       = poppy sim $(SIM_THREADS) --stop-after-errors 20 -f {filelist} --top {top} --seed {seed}
SIM_BUILD     = poppy sim $(SIM_THREADS) --lint-only -f {filelist} --top {top}
# Random start state of one module, for a test option random-init=MODULE
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}

# ============================================================================
# Elaboration check
# ============================================================================
# The macro black boxes are trusted and kept as instances.
ELAB_OPTIONS  = --rules chip --no-latches --ours syn/fakeram7_2048x39.v \
                --ours syn/fakeregfile_128x64.v --ours syn/fakeregfile_64x64.v --empty-blackboxes

# $(call elab_command,TOP,FILELIST)
elab_command  = gatesyn lint --top $(1) $(ELAB_OPTIONS) -f $(2)

# ============================================================================
# Synthesis
# ============================================================================
# $(call synth_command,TOP,FILELIST,SDC,OUTDIR,LIBERTY FILES)
synth_command = SYNTH_THREADS=$(JOBS) gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5)

# ============================================================================
# Installed commands
# ============================================================================
TEAM_TOOLS    = gatesyn laypnr poppy eqcheck

# ============================================================================
# Layout
# ============================================================================
# The stock flow runs on the router with the synthesized netlist. The -o
# options keep the flow from redoing its own synthesis.
# $(call pnr_command,RUN,TOP,NETLIST,WORK_HOME)
pnr_command   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk OPENROAD_EXE=$$(command -v laypnr) \
                WORK_HOME=$(4) NUM_CORES=$(PNR_CORES) PNR_RUN=$(1) PNR_TOP=$(2) PNR_NETLIST=$(3) \
                -o $(4)/results/asap7/$(1)/base/1_2_yosys.v -o $(4)/results/asap7/$(1)/base/1_2_yosys.sdc

# ============================================================================
# Equivalence
# ============================================================================
# Synthesis for layout also writes the stages that guide the check.
# $(call pnr_synth_command,TOP,FILELIST,SDC,OUTDIR,LIBERTY FILES)
pnr_synth_command = SYNTH_STAGES=1 $(call synth_command,$(1),$(2),$(3),$(4),$(5))

# $(call equiv_command,TOP,FILELIST,NETLIST,STAGES,WORKDIR,LIBERTY FILES)
equiv_command = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)

# ============================================================================
# Gate-level simulation
# ============================================================================
# Cell models run without their specify blocks, from X.
GLS_RUN       = poppy sim --stop-after-errors 20 -nospecify --timescale 1ns/1ps $(addprefix -v ,$(GLS_CELLS)) \
                -f {filelist} --top {top} --seed {seed}
