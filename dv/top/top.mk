# ============================================================================
# top.mk : test programs, commit logs and top-level tests
# ============================================================================

TOP_BUILD    := $(BUILD)/top
TOP_CASES    := dv/tests/cases
TOP_LIST     := dv/top/top.f

# ----------------------------------------------------------------------------
# Programs and their link addresses
# ----------------------------------------------------------------------------

TOP_PROGRAMS := detector_seq compress cache_thrash device_regs

BASE_detector_seq := 0x80000000
BASE_compress     := 0x81000000
BASE_cache_thrash := 0x82000000
BASE_device_regs  := 0x83000000

RV_PREFIX  ?= riscv64-unknown-elf-
RV_CC      := $(RV_PREFIX)gcc
RV_OBJCOPY := $(RV_PREFIX)objcopy
RV_EMU     ?= qemu-riscv64
PYTHON     ?= python3

RV_CFLAGS  := -march=rv64imafd -mabi=lp64d -mcmodel=medany -O2 -ffreestanding \
              -fno-builtin -fno-tree-loop-distribute-patterns -Wall -Wextra
RV_LDFLAGS := -nostdlib -static -no-pie -T $(TOP_CASES)/case.ld \
              -Wl,--no-warn-rwx-segments

TOP_ELFS    := $(TOP_PROGRAMS:%=$(TOP_BUILD)/%.elf)
TOP_IMAGES  := $(TOP_PROGRAMS:%=$(TOP_BUILD)/%.hex)
TOP_COMMITS := $(TOP_PROGRAMS:%=$(TOP_BUILD)/%.commit)

TOP_TEST_DEPS += $(TOP_IMAGES) $(TOP_COMMITS)

.PHONY: top-programs top-run top-verilator top-clean
.SECONDARY: $(TOP_ELFS)

top-programs: $(TOP_IMAGES) $(TOP_COMMITS)

# Each program is one C or assembly file of the same name
$(foreach program,$(TOP_PROGRAMS),$(eval \
  $(TOP_BUILD)/$(program).elf: $(wildcard $(TOP_CASES)/$(program).c $(TOP_CASES)/$(program).S)))

$(TOP_BUILD)/%.elf: $(TOP_CASES)/crt0.S $(TOP_CASES)/case.ld
	@mkdir -p $(@D)
	$(RV_CC) $(RV_CFLAGS) $(RV_LDFLAGS) -Wl,--defsym=CASE_BASE=$(BASE_$*) \
	  $(TOP_CASES)/crt0.S $(filter %.c %.S,$(filter-out %/crt0.S,$^)) -o $@

# 64-bit words, little-endian, addresses in words
$(TOP_BUILD)/%.hex: $(TOP_BUILD)/%.elf
	$(RV_OBJCOPY) -O verilog --verilog-data-width=8 $< $@

# The emulator log is large, so it is removed once converted
$(TOP_BUILD)/%.commit: $(TOP_BUILD)/%.elf scripts/commit_log.py
	$(RV_EMU) -one-insn-per-tb -d in_asm,cpu,fpu,nochain -D $(TOP_BUILD)/$*.emu.log $<
	$(PYTHON) scripts/commit_log.py $(TOP_BUILD)/$*.emu.log -n $* -o $@
	@rm -f $(TOP_BUILD)/$*.emu.log

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------

# One test by name: make top-run TEST=program_all SEED=3 [TOP_ARGS=+PROGRAM=...]
SEED     ?= 1
TOP_ARGS ?=

top-run: $(TOP_TEST_DEPS)
	$(SIM_RUN) -f $(TOP_LIST) --top tb_top --seed $(SEED) +TEST=$(TEST) $(TOP_ARGS)

# Verilator build of the same testbench, for coverage runs:
# $(TOP_BUILD)/obj/tb_top +TEST=program_all +SEED=5
VERILATOR       ?= verilator
TOP_VL_FLAGS    ?=

top-verilator: $(TOP_TEST_DEPS)
	$(VERILATOR) --binary --timing --assert $(TOP_VL_FLAGS) --top-module tb_top -f $(TOP_LIST) \
	  --Mdir $(TOP_BUILD)/obj -j $(JOBS) -o tb_top

top-clean:
	rm -rf $(TOP_BUILD)
