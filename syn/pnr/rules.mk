# Layout, equivalence and gate-level simulation of one block, outside CI
# (SYN_TOP=mms_rx, the default, mms_tx or mms_frer)

include tools/pnr.mk

# Each block has its own layout config, constraints and output folder
PNR_OUT = build/pnr/$(SYN_TOP)
PNR_CONFIG = syn/pnr/$(SYN_TOP).mk
PNR_WORK = $(PNR_OUT)/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(SYN_TOP)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(SYN_TOP)/base
PNR_SYN_OUT = $(PNR_OUT)/synth
PNR_NETLIST = $(PNR_SYN_OUT)/$(SYN_TOP).v
PNR_ROUTED = $(PNR_RESULTS)/6_final.v
PNR_SUMMARY = $(PNR_OUT)/$(SYN_TOP).summary

EQ_OUT = $(PNR_OUT)/eq
EQ_REF_OUT = $(PNR_OUT)/ref
EQ_BUDGET_S ?= 1800

# Gate-level test of each block: its top-level testbench without the RTL and
# the bound checkers, which look inside the units, and the DPI library it needs
GLS_OUT = $(PNR_OUT)/gls
GLS_TEST ?= smoke
GLS_SEED ?= 1
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_CHECKER := syn/pnr/mms_outputs_known.sv

GLS_TB_FILELIST_mms_rx := dv/tb/top.f
GLS_TB_TOP_mms_rx := mms_tb
GLS_TB_DPI_mms_rx = $(TB_DPI)

GLS_TB_FILELIST_mms_tx := dv/tx/top.f
GLS_TB_TOP_mms_tx := mms_txtb
GLS_TB_DPI_mms_tx = $(TXTB_DPI)

# The frame replication and elimination testbench needs no DPI library
GLS_TB_FILELIST_mms_frer := dv/frer/top.f
GLS_TB_TOP_mms_frer := mms_frtb
GLS_TB_DPI_mms_frer :=

GLS_TB_FILELIST = $(GLS_TB_FILELIST_$(SYN_TOP))
GLS_TB_TOP = $(GLS_TB_TOP_$(SYN_TOP))
GLS_TB_DPI = $(GLS_TB_DPI_$(SYN_TOP))

CLEAN_DIRS += build/pnr

.PHONY: pnr pnr-synth pnr-layout pnr-equivalence pnr-gate-sim pnr-summary

# Every step runs even after a failed one, so that the summary has all figures
pnr:
	@[ -f $(PNR_CONFIG) ] && [ -f $(SYN_SDC) ] || { echo "pnr: no layout config $(PNR_CONFIG) or constraints $(SYN_SDC) for $(SYN_TOP)"; exit 1; }
	@mkdir -p $(PNR_OUT)
	@rm -f $(PNR_OUT)/*.status
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-synth; echo $$? > $(PNR_OUT)/synth.status; \
	if [ "$$(cat $(PNR_OUT)/synth.status)" = 0 ]; then \
	  $(MAKE) --no-print-directory pnr-layout; echo $$? > $(PNR_OUT)/layout.status; \
	  $(MAKE) --no-print-directory pnr-equivalence; echo $$? > $(PNR_OUT)/equivalence.status; \
	  $(MAKE) --no-print-directory pnr-gate-sim; echo $$? > $(PNR_OUT)/gate_sim.status; \
	fi; \
	echo $$(( $$(date +%s) - start )) > $(PNR_OUT)/seconds.status; \
	$(MAKE) --no-print-directory pnr-summary

# Synthesis as make synth runs it, into this block's own folder, with the
# reference for the equivalence check written from the same sources just
# before. Its own verdict is on ideal clocks, so a timing miss there is
# reported and the layout is judged on routed figures.
pnr-synth:
	rm -rf $(PNR_SYN_OUT)
	@mkdir -p $(EQ_REF_OUT)
	@touch $(PNR_OUT)/synth.start
	$(call eq_ref,$(SYN_FILELIST),$(SYN_TOP),$(EQ_REF_OUT)/ref.v,$(SYN_MACRO_LIBS_$(SYN_TOP))) > $(EQ_REF_OUT)/ref.log 2>&1 || { cat $(EQ_REF_OUT)/ref.log; exit 1; }
	@$(MAKE) --no-print-directory synth SYN_OUT=$(PNR_SYN_OUT) > $(PNR_OUT)/synth.log 2>&1; echo $$? > $(PNR_OUT)/synth_timing.status; \
	tail -n 3 $(PNR_OUT)/synth.log
	@if [ ! $(PNR_NETLIST) -nt $(PNR_OUT)/synth.start ]; then \
	  echo "pnr: synthesis wrote no new netlist, see $(PNR_OUT)/synth.log"; exit 1; \
	fi
	@changed=$$(find $$(grep -v '^+' $(SYN_FILELIST)) rtl/include -newer $(PNR_OUT)/synth.start); \
	if [ -n "$$changed" ]; then echo "pnr: sources changed during synthesis: $$changed"; exit 1; fi

# Place and route from the synthesized netlist; the flow starts afresh each time
pnr-layout:
	@[ -n "$(FLOW_HOME)" ] && [ -f $(PNR_FLOW_MAKEFILE) ] || { echo "pnr: FLOW_HOME names no flow"; exit 1; }
	@[ -f $(PNR_NETLIST) ] || { echo "pnr: no netlist $(PNR_NETLIST), run make pnr"; exit 1; }
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_RESULTS)
	cp -p $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp -p $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_OUT) && $(call pnr_flow,$(CURDIR)/$(PNR_CONFIG),$(CURDIR)/$(PNR_WORK),$(CURDIR)/$(PNR_RESULTS),$(CURDIR)/$(PNR_NETLIST)) \
	  > $(CURDIR)/$(PNR_OUT)/flow.log 2>&1 || { tail -n 30 $(CURDIR)/$(PNR_OUT)/flow.log; echo "pnr: the flow FAILED"; exit 1; }
	@[ -f $(PNR_REPORTS)/signoff.txt ] || { echo "pnr: the flow wrote no sign-off figures"; exit 1; }
	cat $(PNR_REPORTS)/signoff.txt

# Routed netlist against the RTL. The checker refuses inputs in its working
# folder and paths through links, so the inputs are copied into in/.
pnr-equivalence:
	@[ -f $(PNR_ROUTED) ] || { echo "pnr: no routed netlist $(PNR_ROUTED)"; exit 1; }
	@[ -f $(EQ_REF_OUT)/ref.v ] || { echo "pnr: no reference $(EQ_REF_OUT)/ref.v, run make pnr"; exit 1; }
	rm -rf $(EQ_OUT)
	mkdir -p $(EQ_OUT)/in
	cp $(EQ_REF_OUT)/ref.v $(EQ_REF_OUT)/ref.v.boxes $(PNR_ROUTED) $(EQ_OUT)/in/
	mv $(EQ_OUT)/in/$(notdir $(PNR_ROUTED)) $(EQ_OUT)/in/net.v
	libs=$$(printf "'%s', " $(SYN_LIBS)); \
	sed -e "s|@TOP@|$(SYN_TOP)|g" -e "s|@CLOCK@|clk|g" -e "s|@BUDGET@|$(EQ_BUDGET_S)|g" \
	  -e "s|@LIBS@|$${libs%, }|" $(EQ_JOB_TEMPLATE) > $(EQ_OUT)/job.yaml
	@if [ -d $(SYN_OUT)/stages ]; then \
	  cp -r $(SYN_OUT)/stages $(EQ_OUT)/in/stages && echo "hints: ['in/stages']" >> $(EQ_OUT)/job.yaml; \
	else \
	  echo "pnr: synthesis wrote no stages, so the proof runs without hints"; \
	fi
	$(call eq_run,$(EQ_OUT)) > $(EQ_OUT)/run.log 2>&1; status=$$?; tail -n 2 $(EQ_OUT)/run.log; \
	echo "pnr: equivalence check exit $$status"; exit $$status

# One top-level test on the synthesized netlist, from X (no random start
# state). The bound checker fails the test on a control output that is
# unknown at any edge after reset, and its count shows that it ran.
pnr-gate-sim:
	@[ -f $(PNR_NETLIST) ] || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	@[ -n "$(GLS_TB_TOP)" ] || { echo "pnr: no gate-level testbench for $(SYN_TOP)"; exit 1; }
	$(if $(GLS_TB_DPI),$(MAKE) --no-print-directory $(GLS_TB_DPI))
	@mkdir -p $(GLS_OUT)
	@{ echo "+incdir+rtl/include"; echo "$(PNR_NETLIST)"; \
	  for cell in $(GLS_CELLS); do echo "$$cell"; done; \
	  echo "$(GLS_CHECKER)"; echo "syn/pnr/$(SYN_TOP)_outputs.sv"; \
	  grep -v -e '^-f rtl/' -e '^-f dv/checkers/' $(GLS_TB_FILELIST); } > $(GLS_OUT)/gate.f
	$(call gls_run,$(GLS_OUT)/gate.f,$(GLS_TB_TOP),$(GLS_SEED),$(GLS_TB_DPI),+test=$(GLS_TEST) +name=gate-$(GLS_TEST) +seed=$(GLS_SEED)) \
	  > $(GLS_OUT)/$(GLS_TEST).log 2>&1; status=$$?; tail -n 15 $(GLS_OUT)/$(GLS_TEST).log; \
	if [ $$status -eq 0 ] && ! grep -Eq 'outputs known: checked [1-9][0-9]* edges, 0 unknown' $(GLS_OUT)/$(GLS_TEST).log; then \
	  echo "pnr: the gate-level log has no clean count of known outputs"; status=1; \
	fi; \
	echo "pnr: gate-level $(GLS_TEST) exit $$status"; exit $$status

pnr-summary:
	python3 syn/pnr/pnr_summary.py --top $(SYN_TOP) --out $(PNR_OUT) --signoff $(PNR_REPORTS)/signoff.txt \
	  --synth-summary $(PNR_SYN_OUT)/$(SYN_TOP).summary --summary $(PNR_SUMMARY)
