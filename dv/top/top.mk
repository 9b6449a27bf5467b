# Top-level programs, Spike traces and simulation runs.

DV_BUILD      ?= build/dv
DV_PROG       := $(DV_BUILD)/prog
DV_LOGS       := $(DV_BUILD)/logs
DV_CASES      := dv/tests/cases
DV_CC         ?= riscv64-unknown-elf-gcc
DV_PYTHON     ?= python3
DV_CFLAGS     := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -fno-builtin \
                 -nostdlib -nostartfiles -I$(DV_CASES) -T $(DV_CASES)/link.ld \
                 -Wl,--no-warn-rwx-segments
DV_CRT0       := $(DV_CASES)/crt0.S
DV_DEPS       := $(DV_CRT0) $(DV_CASES)/link.ld $(DV_CASES)/enc_test.h

# PROGRAMS
DV_KERNELS    := sort hash list memcpy
DV_ISA        := $(patsubst $(DV_CASES)/isa/%.S,%,$(wildcard $(DV_CASES)/isa/*.S))
DV_SYSTEM     := $(patsubst $(DV_CASES)/system/%.S,%,$(wildcard $(DV_CASES)/system/*.S))
DV_DIRECTED   := $(patsubst $(DV_CASES)/directed/%.S,%,$(wildcard $(DV_CASES)/directed/*.S))
DV_MEASURE    := ltu_cache ltu_sq branch_restart
DV_SEEDS      ?= 1 2 3 4 5 6 7 8
DV_LONG_SEEDS ?= $(shell seq 1 64)
DV_INT_SEEDS  ?= $(shell seq 1 16)
DV_INT_LENGTH ?= 2400
DV_GEN        := $(addprefix gen_,$(DV_SEEDS)) $(addprefix gen_int_,$(DV_INT_SEEDS))
DV_GEN_LONG   := $(addprefix gen_,$(DV_LONG_SEEDS)) $(addprefix gen_int_,$(DV_LONG_SEEDS))
DV_PMP_FETCH  := pmp_prefetch
DV_PROGRAMS   := $(DV_KERNELS) $(DV_ISA) $(DV_SYSTEM) \
                 $(filter-out vm_% $(DV_PMP_FETCH),$(DV_DIRECTED)) $(DV_MEASURE) $(DV_GEN)

# PRIVILEGE AND TRANSLATION MODES
# Every program above runs in M mode. The matrix programs also run in S and
# U mode with each translation. The vm_ programs and the page-table random
# programs edit page tables, so they run in S mode with Sv39 and Sv48, and
# gen_vm also in four VS modes. The m_ and h_ programs set up their modes
# themselves and run in M mode only. PMP does not bind M mode, so
# pmp_prefetch runs in S mode with Sv39 and in U mode without translation.
# The guest modes (VS or VU, then vsatp, then hgatp) run a few matrix
# programs each, and the kernels and gen_int_1 run in four of them. The
# long runs at the end of this file widen every one of these sets.
DV_HOST_MODES := s_bare s_sv39 s_sv48 u_bare u_sv39 u_sv48
DV_GUEST_MODES := $(foreach guest,vs vu,$(foreach stage,bare sv39 sv48, \
                    $(addprefix $(guest)_$(stage)_,bare sv39x4 sv48x4)))
DV_PRIVILEGES := $(DV_HOST_MODES) $(DV_GUEST_MODES)
DV_TRANSLATED := s_sv39 s_sv48
DV_MATRIX     ?= sort trap exception_slots bus_error pmp_granule gen_int_1 gen_irqd_5
DV_GUEST_MATRIX ?= trap exception_slots gen_irqd_5
DV_GUEST_KERNELS ?= $(DV_KERNELS) gen_int_1
DV_GUEST_KERNEL_MODES ?= vs_sv39_sv39x4 vs_sv48_sv39x4 vu_bare_sv48x4 vu_sv48_sv48x4
DV_VM         := $(filter vm_%,$(DV_DIRECTED))
DV_PMP_MODES  := s_sv39 u_bare
DV_ANY_MODE    = $(filter-out m_% h_% $(DV_M_ONLY),$(DV_PROGRAMS)) $(DV_PMP_FETCH)

# fetch_top_page expects the access fault of Bare M mode at the top of the
# address space, and irq_mip_latch writes mideleg and mip, so both run in M
# mode only.
DV_M_ONLY     := fetch_top_page irq_mip_latch

# Programs that switch modes by their own MRET and SRET flows fail on Spike
# itself in every guest mode, and pmp_prefetch's machine handler knows the
# environment calls of S and U only, so it runs in the VU modes alone.
DV_HOST_ONLY  := frm_reserved irq_wfi mstatus_traps priv_delegation
DV_ANY_GUEST   = $(filter-out $(DV_HOST_ONLY) $(DV_PMP_FETCH),$(DV_ANY_MODE))
DV_VU_MODES    = $(filter vu_%,$(DV_GUEST_MODES))
DV_VM_SEEDS   ?= 1 2
DV_VM_GEN     := $(addprefix gen_vm_,$(DV_VM_SEEDS))
DV_VM_GEN_LONG := $(addprefix gen_vm_,$(DV_LONG_SEEDS))
dv_comma      := ,
dv_empty      :=
dv_space      := $(dv_empty) $(dv_empty)
dv_list        = $(subst $(dv_space),$(dv_comma),$(strip $(1)))

dv_images = $(foreach name,$(1),$(DV_PROG)/$(name).elf $(DV_PROG)/$(name).trace)

$(DV_PROG):
	mkdir -p $@

$(addprefix $(DV_PROG)/,$(addsuffix .elf,$(DV_KERNELS))): $(DV_PROG)/%.elf: \
    $(DV_CASES)/kernels/%.c $(DV_CASES)/kernels/kernel.h $(DV_DEPS) | $(DV_PROG)
	$(DV_CC) $(DV_CFLAGS) $(DV_CRT0) $< -o $@

$(addprefix $(DV_PROG)/,$(addsuffix .elf,$(DV_ISA))): $(DV_PROG)/%.elf: \
    $(DV_CASES)/isa/%.S $(DV_DEPS) | $(DV_PROG)
	$(DV_CC) $(DV_CFLAGS) $(DV_CRT0) $< -o $@

$(addprefix $(DV_PROG)/,$(addsuffix .elf,$(DV_SYSTEM))): $(DV_PROG)/%.elf: \
    $(DV_CASES)/system/%.S $(DV_DEPS) | $(DV_PROG)
	$(DV_CC) $(DV_CFLAGS) $(DV_CRT0) $< -o $@

$(addprefix $(DV_PROG)/,$(addsuffix .elf,$(DV_DIRECTED))): $(DV_PROG)/%.elf: \
    $(DV_CASES)/directed/%.S $(wildcard $(DV_CASES)/directed/*.h) $(DV_DEPS) | $(DV_PROG)
	$(DV_CC) $(DV_CFLAGS) $(DV_CRT0) $< -o $@

$(addprefix $(DV_PROG)/,$(addsuffix .elf,$(DV_MEASURE))): $(DV_PROG)/%.elf: \
    $(DV_CASES)/measure/%.S $(DV_DEPS) | $(DV_PROG)
	$(DV_CC) $(DV_CFLAGS) $(DV_CRT0) $< -o $@

# Integer-only random programs (no FPU streams) on their own seeds. The
# random program rules name their images, so the mode images never take
# them for intermediate files.
$(patsubst %,$(DV_PROG)/gen_int_%.elf,$(sort $(DV_INT_SEEDS) $(DV_LONG_SEEDS))): \
    $(DV_PROG)/gen_int_%.elf: dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile int --length $(DV_INT_LENGTH) --out $@ \
	  --cases $(DV_CASES) --cc $(DV_CC)

# Random programs with the page-table stream, for the translated S and VS runs
$(patsubst %,$(DV_PROG)/%.elf,$(DV_VM_GEN_LONG)): $(DV_PROG)/gen_vm_%.elf: dv/gen/enc_gen.py \
    $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile vm --length 1500 --out $@ \
	  --cases $(DV_CASES) --cc $(DV_CC)

$(patsubst %,$(DV_PROG)/gen_%.elf,$(sort $(DV_SEEDS) $(DV_LONG_SEEDS))): $(DV_PROG)/gen_%.elf: \
    dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --out $@ --cases $(DV_CASES) --cc $(DV_CC)

$(DV_PROG)/%.trace: $(DV_PROG)/%.elf dv/top/spike_trace.py
	$(DV_PYTHON) dv/top/spike_trace.py $< $@

# The image of a lower-mode run is the program with enc_run_mode set
define DV_MODE_RULE
$(DV_PROG)/$(1)/%.elf $(DV_PROG)/$(1)/%.trace: $(DV_PROG)/%.elf dv/top/spike_trace.py
	@mkdir -p $(DV_PROG)/$(1)
	$(DV_PYTHON) dv/top/spike_trace.py --mode $(1) --image $(DV_PROG)/$(1)/$$*.elf $$< \
	  $(DV_PROG)/$(1)/$$*.trace
endef
$(foreach mode,$(DV_PRIVILEGES),$(eval $(call DV_MODE_RULE,$(mode))))

dv_mode_images = $(foreach mode,$(2),$(foreach name,$(1),$(DV_PROG)/$(mode)/$(name).elf \
                   $(DV_PROG)/$(mode)/$(name).trace))
DV_MODE_IMAGES = $(call dv_mode_images,$(DV_MATRIX),$(DV_HOST_MODES)) \
                 $(call dv_mode_images,$(DV_GUEST_MATRIX),$(DV_GUEST_MODES)) \
                 $(call dv_mode_images,$(DV_GUEST_KERNELS),$(DV_GUEST_KERNEL_MODES)) \
                 $(call dv_mode_images,$(DV_VM),$(DV_TRANSLATED)) \
                 $(call dv_mode_images,$(DV_VM_GEN),$(DV_TRANSLATED)) \
                 $(call dv_mode_images,$(DV_PMP_FETCH),$(DV_PMP_MODES))

# RUNS
# Every run goes to the one Verilator build of the testbench, which checks
# the assertions and writes the coverage data of each run beside its log.
# DV_RUN_SIM compiles and runs each program in the simulator instead.
DV_SIM_SEED   ?= 1
DV_JOBS       ?= $(shell nproc)
DV_TIMEOUT    ?= 1800
DV_FILELISTS  := --filelist rtl/enc_core.f --filelist rtl/enc_core_chk_all.f \
                 --filelist dv/top/tb_enc_core.f
DV_RUN         = $(DV_PYTHON) dv/top/run_suite.py --prebuilt \
                 --sim "$(DV_TOP_BIN) $(DV_START) +verilator+coverage+file+{stem}.dat" \
                 --programs $(DV_PROG) --logs $(DV_LOGS) --jobs $(DV_JOBS) --seed $(DV_SIM_SEED) \
                 --timeout $(DV_TIMEOUT)
DV_RUN_SIM     = $(DV_PYTHON) dv/top/run_suite.py --sim "$(SIM_RUN)" $(DV_FILELISTS) \
                 --programs $(DV_PROG) --logs $(DV_LOGS) --jobs $(DV_JOBS) --seed $(DV_SIM_SEED) \
                 --timeout $(DV_TIMEOUT)
DV_PLUSARGS   := --plusargs "bus_error=+L2_ERRORS"
DV_PLUSARGS   += --plusargs "vm_io_fault=+L2_ERRORS" --plusargs "vm_atomic_fault=+L2_ERRORS"

# Reset runs: in mid-traffic (twice), with a snoop in the first cycle after
# reset, and from a random start state
DV_RESET_MID  := sort@reset memcpy@reset_twice sort@first_access
DV_RESET_RUNS := $(DV_RESET_MID) sort@random_init gen_int_1@random_init
DV_RESET_PLUSARGS := --plusargs "sort@reset=+RESET_AT=2000" \
                 --plusargs "memcpy@reset_twice=+RESET_AT=1500 +RESET_COUNT=2" \
                 --plusargs "sort@first_access=+RESET_AT=1000 +L2_SNOOP_AFTER_RESET"
DV_RESET_ARGS  = $(DV_RESET_PLUSARGS) \
                 --sim-options "sort@random_init=$(SIM_RANDINIT)" \
                 --sim-options "gen_int_1@random_init=$(SIM_RANDINIT)"

# Random integer programs with interrupts on, each run with the inputs
# raised at random moments and right after scalar flushes
DV_IRQ_SEEDS  ?= 1 2 3 4
DV_IRQ        := $(addprefix gen_irq_,$(DV_IRQ_SEEDS))
DV_PROGRAMS   += $(DV_IRQ)
DV_PLUSARGS   += $(foreach name,$(DV_IRQ),--plusargs "$(name)=+IRQ_PERIOD=150 +IRQ_ON_SCALAR")

# The same with the supervisor interrupts delegated, so that only the machine
# ones may be taken while the program runs in M mode. Seed 5 is also in the
# matrix, where the delegated ones go to the supervisor handler.
DV_IRQD_SEEDS ?= 5 6
DV_IRQD       := $(addprefix gen_irqd_,$(DV_IRQD_SEEDS))
DV_PROGRAMS   += $(DV_IRQD)
DV_PLUSARGS   += $(foreach name,$(DV_IRQD),--plusargs "$(name)=+IRQ_PERIOD=150 +IRQ_DELEGATED=222")

$(patsubst %,$(DV_PROG)/gen_irqd_%.elf,$(sort $(DV_IRQD_SEEDS) $(DV_LONG_SEEDS))): \
    $(DV_PROG)/gen_irqd_%.elf: \
    dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile int --irq --delegate \
	  --length $(DV_INT_LENGTH) --out $@ --cases $(DV_CASES) --cc $(DV_CC)

$(patsubst %,$(DV_PROG)/gen_irq_%.elf,$(sort $(DV_IRQ_SEEDS) $(DV_LONG_SEEDS))): \
    $(DV_PROG)/gen_irq_%.elf: \
    dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile int --irq --length $(DV_INT_LENGTH) \
	  --out $@ --cases $(DV_CASES) --cc $(DV_CC)

# Random integer programs with AMO, LR/SC, fence and I/O streams
DV_ATOM_SEEDS ?= 1 2 3 4
DV_ATOM       := $(addprefix gen_atom_,$(DV_ATOM_SEEDS))
DV_PROGRAMS   += $(DV_ATOM)

$(patsubst %,$(DV_PROG)/gen_atom_%.elf,$(sort $(DV_ATOM_SEEDS) $(DV_LONG_SEEDS))): \
    $(DV_PROG)/gen_atom_%.elf: \
    dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile atomic --length $(DV_INT_LENGTH) \
	  --out $@ --cases $(DV_CASES) --cc $(DV_CC)

# Random programs of the hypervisor streams. The hyp profile (hypervisor and
# VS CSRs, HLV, HLVX, HSV and HFENCE) runs in M mode and in host and guest
# modes, where the same ops become illegal or virtual instructions. The hvm
# profile writes two-stage tables and runs in the guest modes with both
# stages on, and the page-table random programs run in guest modes too.
DV_HYP_SEEDS  ?= 1 2
DV_HYP        := $(addprefix gen_hyp_,$(DV_HYP_SEEDS))
DV_HYP_MODES  := s_sv39 u_bare vs_bare_bare vs_sv39_bare vs_sv48_bare vu_bare_bare vu_sv39_bare \
                 vu_sv48_bare
DV_PROGRAMS   += $(DV_HYP)
DV_HVM_SEEDS  ?= 1 2
DV_HVM        := $(addprefix gen_hvm_,$(DV_HVM_SEEDS))
DV_HVM_MODES  := vs_sv39_sv39x4 vs_sv48_sv48x4 vs_sv39_sv48x4 vs_sv48_sv39x4
DV_VM_GUEST_MODES := vs_sv39_bare vs_sv48_bare vs_sv39_sv39x4 vs_sv48_sv48x4
DV_MODE_IMAGES += $(call dv_mode_images,$(DV_HYP),$(DV_HYP_MODES)) \
                  $(call dv_mode_images,$(DV_HVM),$(DV_HVM_MODES)) \
                  $(call dv_mode_images,$(DV_VM_GEN),$(DV_VM_GUEST_MODES))

$(patsubst %,$(DV_PROG)/gen_hyp_%.elf,$(sort $(DV_HYP_SEEDS) $(DV_LONG_SEEDS))): \
    $(DV_PROG)/gen_hyp_%.elf: \
    dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile hyp --length $(DV_INT_LENGTH) \
	  --out $@ --cases $(DV_CASES) --cc $(DV_CC)

$(patsubst %,$(DV_PROG)/gen_hvm_%.elf,$(sort $(DV_HVM_SEEDS) $(DV_LONG_SEEDS))): \
    $(DV_PROG)/gen_hvm_%.elf: \
    dv/gen/enc_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_gen.py --seed $* --profile hvm --length 1500 \
	  --out $@ --cases $(DV_CASES) --cc $(DV_CC)

# Store ownership errors, in M mode and in S mode with Sv39, and bus order
# around instruction prefetch in M mode, each with its L2 settings. The
# handler of the first takes environment calls from S and M only, and the
# order of the second is that of Bare M mode, so neither runs in the other
# lower modes. The prefetch programs place their routine at 0x8070_0000.
DV_STORE_ERROR := store_error_head store_error_fault
DV_PREFETCH_ORDER := prefetch_target prefetch_target_hold
DV_HOLD_ORDER := +L2_READ_BEFORE=80701000,40000040,1,80711000
DV_PLUSARGS   += --plusargs "store_error_head=+L2_UNIQUE_SLVERR=80600000@300 +MAX_CYCLES=100000" \
                 --plusargs "store_error_fault=+L2_UNIQUE_SLVERR=80610000@3 +MAX_CYCLES=100000" \
                 --plusargs "prefetch_target=+L2_READ_DELAY=80700000@320 \
                   +L2_READ_DURING=80701000,80700000,1" \
                 --plusargs "prefetch_target_hold=$(DV_HOLD_ORDER)"
$(addprefix $(DV_PROG)/,$(addsuffix .elf,$(DV_PREFETCH_ORDER))): \
    DV_CFLAGS += -Wl,--section-start=.prefetch_far=0x80700000
DV_MODE_IMAGES += $(call dv_mode_images,$(DV_STORE_ERROR),s_sv39)
DV_M_ONLY     += $(DV_STORE_ERROR) $(DV_PREFETCH_ORDER)

.PHONY: dv-programs dv-test dv-measure dv-reset dv-all

dv-programs: $(call dv_images,$(DV_PROGRAMS)) $(DV_MODE_IMAGES)

# Runs in the lower modes
# Every program runs in both dispatch modes in M mode. In the lower modes
# the guest matrix runs in both, so that scalar dispatch meets every
# translation mode, and the other runs in grouped dispatch only, which
# holds make test to its time budget on two cores. The long runs use both
# dispatch modes everywhere.
DV_LOWER_DISPATCH ?= --modes grouped
DV_PMP_RUN   = $(DV_RUN) --tag .pmp --privileges $(call dv_list,$(DV_PMP_MODES)) $(DV_PMP_FETCH)
DV_MODE_RUNS = $(DV_RUN) --tag .modes $(DV_LOWER_DISPATCH) $(DV_PLUSARGS) \
                 --privileges $(call dv_list,$(DV_HOST_MODES)) $(DV_MATRIX); \
               $(DV_RUN) --tag .guest $(DV_PLUSARGS) --privileges $(call dv_list,$(DV_GUEST_MODES)) \
                 $(DV_GUEST_MATRIX); \
               $(DV_RUN) --tag .guest_kernels $(DV_LOWER_DISPATCH) \
                 --privileges $(call dv_list,$(DV_GUEST_KERNEL_MODES)) $(DV_GUEST_KERNELS) \
               $(if $(DV_VM),; $(DV_RUN) --tag .vm $(DV_LOWER_DISPATCH) $(DV_PLUSARGS) \
                 --privileges $(call dv_list,$(DV_TRANSLATED)) $(DV_VM)) \
               $(if $(DV_VM_GEN),; $(DV_RUN) --tag .vm_gen $(DV_LOWER_DISPATCH) \
                 --privileges $(call dv_list,$(DV_TRANSLATED)) $(DV_VM_GEN)) \
               $(if $(DV_PMP_FETCH),; $(DV_PMP_RUN))
DV_MODE_RUNS += ; $(DV_RUN) --tag .hyp $(DV_LOWER_DISPATCH) --privileges $(call dv_list,$(DV_HYP_MODES)) \
                  $(DV_HYP); \
                $(DV_RUN) --tag .hvm $(DV_LOWER_DISPATCH) --privileges $(call dv_list,$(DV_HVM_MODES)) \
                  $(DV_HVM); \
                $(DV_RUN) --tag .vm_guest $(DV_LOWER_DISPATCH) \
                  --privileges $(call dv_list,$(DV_VM_GUEST_MODES)) $(DV_VM_GEN)
DV_MODE_RUNS  += ; $(DV_RUN) --tag .store_error $(DV_LOWER_DISPATCH) $(DV_PLUSARGS) \
                   --privileges s_sv39 $(DV_STORE_ERROR)

# Every program in grouped and scalar dispatch, the matrix in every mode
dv-test: dv-programs
	-$(DV_RUN) $(DV_PLUSARGS) $(DV_PROGRAMS)
	$(DV_MODE_RUNS)

# Target figures from grouped-dispatch runs of the kernels and measurement programs
# Load-to-use is measured again with Sv39 and Sv48 translation in S mode and
# in VS mode with Sv39 under Sv39x4, where it is reported beside S mode with
# Sv39. The kernels run again in S mode with Sv39 for their CPI stacks. The
# SQ figure takes the loads of ltu_sq from main to its end mark, so that the
# start code's loads stay out of it.
DV_LTU        := ltu_cache ltu_sq
DV_LTU_GUEST  := vs_sv39_sv39x4
DV_LTU_MODES  := $(DV_TRANSLATED) $(DV_LTU_GUEST)
DV_STACK_MODES := s_sv39
DV_LTU_WINDOW := --plusargs "ltu_sq=+PIPE_WINDOW=ltu_sq_chase:main:enc_mark_ltu_sq_end"

dv-measure: $(call dv_images,$(DV_KERNELS) $(DV_MEASURE)) \
    $(call dv_mode_images,$(DV_LTU),$(DV_LTU_MODES)) \
    $(call dv_mode_images,$(DV_KERNELS),$(DV_STACK_MODES))
	-$(DV_RUN) --tag .measure --modes grouped $(DV_LTU_WINDOW) $(DV_KERNELS) $(DV_MEASURE)
	-$(DV_RUN) --tag .measure --modes grouped --privileges $(call dv_list,$(DV_LTU_MODES)) \
	  $(DV_LTU_WINDOW) $(DV_LTU)
	-$(DV_RUN) --tag .measure --modes grouped --privileges $(call dv_list,$(DV_STACK_MODES)) \
	  $(DV_KERNELS)
	$(DV_PYTHON) dv/top/measure.py --logs $(DV_LOGS) \
	  $(addprefix --load-to-use-in ,$(DV_LTU_MODES)) --guest-beside $(DV_LTU_GUEST)=s_sv39 \
	  $(addprefix --stack-in ,$(DV_STACK_MODES))

dv-reset: SEED = $(DV_SIM_SEED)
dv-reset: $(call dv_images,sort memcpy gen_int_1)
	$(DV_RUN) --tag .reset $(DV_RESET_ARGS) $(DV_RESET_RUNS)

dv-all: dv-test dv-reset dv-measure

# Result files for the project's test summary, one PASS or FAIL line a run.
# The summary judges them, so a failing run does not stop the make.
RESULTS     ?= build/results
TOP_RESULTS += $(RESULTS)/top.res $(RESULTS)/top_reset.res $(RESULTS)/top_modes.res

$(RESULTS)/top.res: $(call dv_images,$(DV_PROGRAMS)) FORCE
	@mkdir -p $(RESULTS) $(DV_LOGS)
	@$(DV_RUN) $(DV_PLUSARGS) $(DV_PROGRAMS) > $(DV_LOGS)/top.txt 2>&1; \
	  grep -E '^(PASS|FAIL) ' $(DV_LOGS)/top.txt | sed 's/^\(PASS\|FAIL\) /\1 top./' \
	  | tee $@; tail -n 1 $(DV_LOGS)/top.txt

$(RESULTS)/top_modes.res: $(DV_MODE_IMAGES) FORCE
	@mkdir -p $(RESULTS) $(DV_LOGS)
	@{ $(DV_MODE_RUNS); } > $(DV_LOGS)/top_modes.txt 2>&1; \
	  grep -E '^(PASS|FAIL) ' $(DV_LOGS)/top_modes.txt | sed 's/^\(PASS\|FAIL\) /\1 top./' \
	  | tee $@; grep -E '^[0-9]+ passed' $(DV_LOGS)/top_modes.txt

# The random-start runs run in the simulator. Verilator's random start would
# also draw the testbench's reset, which then starts low and has no edge at
# time zero, so the flops would keep their values up to the first clock.
$(RESULTS)/top_reset.res: $(call dv_images,sort memcpy gen_int_1) FORCE
	@mkdir -p $(RESULTS) $(DV_LOGS)/sim
	@{ $(DV_RUN) --tag .reset $(DV_RESET_PLUSARGS) $(filter-out %@random_init,$(DV_RESET_RUNS)); \
	   $(DV_RUN_SIM) --logs $(DV_LOGS)/sim --tag .reset $(DV_RESET_ARGS) \
	     $(filter %@random_init,$(DV_RESET_RUNS)); } > $(DV_LOGS)/top_reset.txt 2>&1; \
	  grep -E '^(PASS|FAIL) ' $(DV_LOGS)/top_reset.txt | sed 's/^\(PASS\|FAIL\) /\1 top./' \
	  | tee $@; grep -E '^[0-9]+ passed' $(DV_LOGS)/top_reset.txt

FORCE:

# L2 model and boundary checker against a small AXI master, no core needed
DV_SELFTEST_LINES := +L2_READ_DELAY=80040000@150 +L2_UNIQUE_SLVERR=80041000@60 \
                     +L2_READ_DURING=80042000,80040000 +L2_READ_BEFORE=80043000,80044000,0,80046000
.PHONY: dv-selftest dv-verilate
dv-selftest:
	mkdir -p $(DV_LOGS)
	printf '%s\n' rtl/enc_pkg.sv rtl/enc_core_chk.sv > $(DV_LOGS)/selftest.f
	cat dv/top/tb_enc_tb_l2.f >> $(DV_LOGS)/selftest.f
	$(SIM_RUN) -f $(DV_LOGS)/selftest.f --top tb_enc_tb_l2 --seed $(DV_SIM_SEED) \
	  +L2_ERRORS +L2_SNOOP=50 $(DV_SELFTEST_LINES) > $(DV_LOGS)/selftest.log 2>&1; \
	  status=$$?; grep -q '^TEST PASSED$$' $(DV_LOGS)/selftest.log && [ $$status -eq 0 ] \
	  && echo "PASS l2_selftest" || { echo "FAIL l2_selftest"; exit 1; }

# The testbench built by Verilator with assertions and line and branch
# coverage. Verilator writes the C++ in one file for each job slot, and a
# sub-make compiles it in this make's slots.
DV_TOP_DIR    := $(DV_BUILD)/verilator
DV_TOP_BIN    := $(DV_TOP_DIR)/Vtb_enc_core
DV_VERILATOR  := verilator --main --exe --timing --assert --coverage-line --coverage-user \
                 -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY

# Every variable starts at one, so the reset synchronizer starts released
# and the testbench's reset at time zero is an edge, as it is from X in the
# simulator. From zero no flop would be reset before the first clock.
DV_START       = +verilator+seed+$(DV_SIM_SEED) +verilator+rand+reset+1

$(DV_TOP_BIN): $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f dv/top/*.sv dv/top/*.f)
	@rm -rf $(DV_TOP_DIR)
	@mkdir -p $(DV_TOP_DIR)
	@$(DV_PYTHON) -c "import sys; sys.path.insert(0, 'dv/top'); import run_suite; \
	  run_suite.flatten(['rtl/enc_core.f', 'rtl/enc_core_chk_all.f', 'dv/top/tb_enc_core.f'], \
	  '$(DV_TOP_DIR)/files.f')"
	@echo "Verilator build of tb_enc_core (log $(DV_TOP_DIR)/build.log)"
	@{ $(DV_VERILATOR) --output-groups $(DV_JOBS) --top-module tb_enc_core -Mdir $(DV_TOP_DIR) \
	     -f $(DV_TOP_DIR)/files.f \
	   && $(MAKE) --no-print-directory -C $(DV_TOP_DIR) -f Vtb_enc_core.mk; \
	 } > $(DV_TOP_DIR)/build.log 2>&1 \
	  || { echo "FAIL tb_enc_core: Verilator build (log $(DV_TOP_DIR)/build.log)"; exit 1; }

dv-verilate: $(DV_TOP_BIN)
dv-test dv-test-long dv-coherent dv-pipe: $(DV_TOP_BIN)

# The target figures stay measured in the simulator, and the reset runs of
# dv-reset run there too, because of the random-start runs below
dv-measure dv-reset: DV_RUN = $(DV_RUN_SIM)

# A few programs also run in the simulator, whose four states let the
# checkers' X checks (a_known and the other $isunknown assertions) act.
# Verilator has two states, where these checks always hold.
DV_SIM_PROGRAMS ?= sort fp gen_int_1 gen_atom_1
TOP_RESULTS     += $(RESULTS)/top_sim.res

$(RESULTS)/top_sim.res: $(call dv_images,$(DV_SIM_PROGRAMS)) FORCE
	@mkdir -p $(RESULTS) $(DV_LOGS)/sim
	@$(DV_RUN_SIM) --logs $(DV_LOGS)/sim --tag .sim --modes grouped $(DV_PLUSARGS) $(DV_SIM_PROGRAMS) \
	  > $(DV_LOGS)/top_sim.txt 2>&1; \
	  grep -E '^(PASS|FAIL) ' $(DV_LOGS)/top_sim.txt | sed 's/^\(PASS\|FAIL\) /\1 top.sim./' \
	  | tee $@; tail -n 1 $(DV_LOGS)/top_sim.txt

# Runs with the L2 model as a second coherent agent. The shared variant
# only grants fills shared or dirty. The coherent variant also snoops at
# random and snoops the line of a WriteBack before taking its AW. The
# directed coherence programs run with their own agent settings.
DV_COH_PROGRAMS ?= sort hash list memcpy loadstore gen_int_1 gen_int_2 gen_int_3 gen_atom_1
DV_COH_DIRECTED := coh_amo_race@race coh_sc_race@race coh_lrsc_snoop@snoop coh_evict@readonce \
                   coh_evict@invalidate coh_clean_shared@clean_shared
DV_COH_RUNS     := $(addsuffix @shared,$(DV_COH_PROGRAMS)) \
                   $(addsuffix @coherent,$(DV_COH_PROGRAMS)) $(DV_COH_DIRECTED)
DV_COH_QUIET    := +L2_COHERENT +L2_SNOOP=0 +L2_SNOOP_WRITEBACK=0
DV_COH_EVICT    := +L2_COHERENT +L2_SNOOP=0 +L2_SNOOP_WRITEBACK=100
DV_COH_ARGS     := $(foreach name,$(DV_COH_PROGRAMS), \
                     --plusargs "$(name)@shared=$(DV_COH_QUIET)" \
                     --plusargs "$(name)@coherent=+L2_COHERENT +L2_SNOOP_SPAN=1000000") \
                   --plusargs "coh_amo_race@race=$(DV_COH_QUIET) +L2_RACE_AGENT" \
                   --plusargs "coh_sc_race@race=$(DV_COH_QUIET) +L2_RACE_AGENT" \
                   --plusargs "coh_lrsc_snoop@snoop=$(DV_COH_QUIET) +L2_RACE_SNOOP=6 +L2_SNOOP_BOUND=200" \
                   --plusargs "coh_evict@readonce=$(DV_COH_EVICT) +L2_WRITEBACK_INVALIDATE=0" \
                   --plusargs "coh_evict@invalidate=$(DV_COH_EVICT) +L2_WRITEBACK_INVALIDATE=100" \
                   --plusargs "coh_clean_shared@clean_shared=$(DV_COH_QUIET) +L2_RACE_SNOOP=8 \
                     +L2_RACE_KINDS=100"
DV_COH_IMAGES    = $(call dv_images,$(DV_COH_PROGRAMS) coh_amo_race coh_sc_race coh_lrsc_snoop \
                     coh_evict coh_clean_shared)

# A store to a line granted shared, answered by one transfer
DV_COH_RUNS     += coh_clean_unique@clean_unique
DV_COH_ARGS     += --plusargs "coh_clean_unique@clean_unique=$(DV_COH_QUIET) +L2_GRANT_PCT=100"
DV_COH_IMAGES   += $(call dv_images,coh_clean_unique)

.PHONY: dv-coherent
dv-coherent: $(DV_COH_IMAGES)
	$(DV_RUN) --tag .coherent $(DV_COH_ARGS) $(DV_COH_RUNS)

TOP_RESULTS += $(RESULTS)/top_coherent.res

$(RESULTS)/top_coherent.res: $(DV_COH_IMAGES) FORCE
	@mkdir -p $(RESULTS) $(DV_LOGS)
	@$(DV_RUN) --tag .coherent $(DV_COH_ARGS) $(DV_COH_RUNS) > $(DV_LOGS)/top_coherent.txt 2>&1; \
	  grep -E '^(PASS|FAIL) ' $(DV_LOGS)/top_coherent.txt | sed 's/^\(PASS\|FAIL\) /\1 top./' \
	  | tee $@; tail -n 1 $(DV_LOGS)/top_coherent.txt

# Bypass-matrix programs: every producer class against every consumer class
# at 0 to 6 independent ops apart, consumers of two producers of different
# latency, dependent chains and write-port collisions. Each seed takes half
# of the matrix. They run in M mode only, because their data sits at a fixed
# physical address.
DV_PIPE_SEEDS      ?= 1 2 3 4
DV_PIPE_LONG_SEEDS ?= $(shell seq 5 68)
DV_PIPE            := $(addprefix gen_pipe_,$(DV_PIPE_SEEDS))
DV_GEN_LONG        += $(addprefix gen_pipe_,$(DV_PIPE_LONG_SEEDS))

$(patsubst %,$(DV_PROG)/gen_pipe_%.elf,$(sort $(DV_PIPE_SEEDS) $(DV_PIPE_LONG_SEEDS))): \
    $(DV_PROG)/gen_pipe_%.elf: dv/gen/enc_pipe_gen.py $(DV_DEPS) | $(DV_PROG)
	$(DV_PYTHON) dv/gen/enc_pipe_gen.py --seed $* --out $@ --cases $(DV_CASES) --cc $(DV_CC)

.PHONY: dv-pipe
dv-pipe: $(call dv_images,$(DV_PIPE))
	-$(DV_RUN) --tag .pipe $(DV_PIPE)

# Prefetch into a region without execute permission, alone
.PHONY: dv-pmp
dv-pmp: $(DV_TOP_BIN) $(call dv_mode_images,$(DV_PMP_FETCH),$(DV_PMP_MODES))
	$(DV_PMP_RUN)

dv-programs: $(call dv_images,$(DV_PIPE))
dv-test: dv-pipe

TOP_RESULTS += $(RESULTS)/top_pipe.res

$(RESULTS)/top_pipe.res: $(call dv_images,$(DV_PIPE)) FORCE
	@mkdir -p $(RESULTS) $(DV_LOGS)
	@$(DV_RUN) --tag .pipe $(DV_PIPE) > $(DV_LOGS)/top_pipe.txt 2>&1; \
	  grep -E '^(PASS|FAIL) ' $(DV_LOGS)/top_pipe.txt | sed 's/^\(PASS\|FAIL\) /\1 top./' \
	  | tee $@; tail -n 1 $(DV_LOGS)/top_pipe.txt

# LONG RUNS
# dv-test-long runs every program of DV_PROGRAMS and the bypass-matrix
# programs in M mode, then every program in every lower mode it can run in,
# all in both dispatch modes. Each random profile runs on 64 seeds, in M
# mode or, for gen_vm and gen_hvm, in the modes of their tables. Left out:
# - m_ and h_ programs, which set up their own modes, and DV_M_ONLY in
#   every lower mode;
# - DV_HOST_ONLY in the guest modes, and pmp_prefetch in M and VS (above);
# - vm_ and gen_vm in U, VU and the modes without satp or vsatp
#   translation, because they write satp, stvec and page tables from S and
#   take the table layout from the satp mode;
# - gen_hvm outside VS with both stages on, because its windows need a VS
#   and a G-stage table and its handler runs in VS;
# - gen_pipe in the lower modes, whose data sits at a fixed physical address.
DV_IRQ_LONG   := $(addprefix gen_irq_,$(DV_LONG_SEEDS))
DV_IRQD_LONG  := $(addprefix gen_irqd_,$(DV_LONG_SEEDS))
DV_GEN_LONG   += $(DV_IRQ_LONG) $(DV_IRQD_LONG) $(addprefix gen_atom_,$(DV_LONG_SEEDS)) \
                 $(addprefix gen_hyp_,$(DV_LONG_SEEDS))
DV_HVM_LONG   := $(addprefix gen_hvm_,$(DV_LONG_SEEDS))
DV_LONG       := $(sort $(DV_PROGRAMS) $(DV_PIPE) $(DV_GEN_LONG))
DV_VM_LONG_MODES := $(DV_TRANSLATED) $(foreach stage,sv39 sv48,$(addprefix vs_$(stage)_,bare sv39x4 sv48x4))
DV_LONG_PLUSARGS := $(DV_PLUSARGS) \
    $(foreach name,$(filter-out $(DV_IRQ),$(DV_IRQ_LONG)),--plusargs "$(name)=+IRQ_PERIOD=150 +IRQ_ON_SCALAR") \
    $(foreach name,$(filter-out $(DV_IRQD),$(DV_IRQD_LONG)),--plusargs "$(name)=+IRQ_PERIOD=150 +IRQ_DELEGATED=222")

.PHONY: dv-programs-long dv-test-long

dv-programs-long: $(call dv_images,$(DV_LONG)) \
    $(call dv_mode_images,$(DV_ANY_MODE),$(DV_HOST_MODES)) \
    $(call dv_mode_images,$(DV_ANY_GUEST),$(DV_GUEST_MODES)) \
    $(call dv_mode_images,$(DV_PMP_FETCH),$(DV_VU_MODES)) \
    $(call dv_mode_images,$(DV_VM) $(DV_VM_GEN_LONG),$(DV_VM_LONG_MODES)) \
    $(call dv_mode_images,$(DV_HVM_LONG),$(DV_HVM_MODES))

dv-test-long: dv-programs-long
	-$(DV_RUN) --tag .long $(DV_LONG_PLUSARGS) $(DV_LONG)
	-$(DV_RUN) --tag .long_modes $(DV_PLUSARGS) --privileges $(call dv_list,$(DV_HOST_MODES)) \
	  $(DV_ANY_MODE)
	-$(DV_RUN) --tag .long_guest $(DV_PLUSARGS) --privileges $(call dv_list,$(DV_GUEST_MODES)) \
	  $(DV_ANY_GUEST)
	-$(DV_RUN) --tag .long_guest_pmp --privileges $(call dv_list,$(DV_VU_MODES)) $(DV_PMP_FETCH)
	$(if $(DV_VM),-$(DV_RUN) --tag .long_vm $(DV_PLUSARGS) \
	  --privileges $(call dv_list,$(DV_VM_LONG_MODES)) $(DV_VM))
	-$(DV_RUN) --tag .long_vm_gen --privileges $(call dv_list,$(DV_VM_LONG_MODES)) $(DV_VM_GEN_LONG)
	-$(DV_RUN) --tag .long_hvm --privileges $(call dv_list,$(DV_HVM_MODES)) $(DV_HVM_LONG)
