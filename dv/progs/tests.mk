# ==============================================================================
# tests.mk: test programs, traces and the reference decoder check
# ==============================================================================

PROG_BUILD   := $(BUILD)/progs
PROG_CASES   := $(sort $(notdir $(basename $(wildcard dv/tests/cases/*.S))))
PROG_COMMON  := $(wildcard dv/tests/cases/common/*)
PROG_CC      := $(RISCV_PREFIX)gcc
PROG_CFLAGS  := -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles \
                -static -T dv/progs/link.ld -I dv/tests/cases/common
SPIKE_FLAGS  := --isa=rv64gc_zicfilp --log-commits -l
SPIKE_LIMIT  := 2000000

# Generated programs: profile and seed in each name, so the set is fixed.
PROG_PROFILES := branch mixed fusion cross trap illegal
PROG_SEEDS    := 1 2 3
PROG_RANDOM   := $(foreach profile,$(PROG_PROFILES),$(foreach seed,$(PROG_SEEDS),rand_$(profile)_$(seed)))
PROG_NAMES    := $(PROG_CASES) $(PROG_RANDOM)

.PHONY: progs $(addprefix progs-,$(PROG_NAMES))

progs: $(foreach name,$(PROG_NAMES),$(PROG_BUILD)/$(name)/trace.txt $(PROG_BUILD)/$(name)/image.hex)

$(foreach name,$(PROG_NAMES),$(eval progs-$(name): $(PROG_BUILD)/$(name)/trace.txt $(PROG_BUILD)/$(name)/image.hex))

# ------------------------------------------------------------------------------
# Build
# ------------------------------------------------------------------------------

$(PROG_BUILD)/%/prog.elf: dv/tests/cases/%.S $(PROG_COMMON) dv/progs/link.ld
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) dv/tests/cases/common/start.S $< -o $@

$(PROG_BUILD)/rand_%/prog.S: dv/progs/gen_prog.py
	@mkdir -p $(@D)
	python3 dv/progs/gen_prog.py --profile $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*)) -o $@

$(PROG_BUILD)/rand_%/prog.elf: $(PROG_BUILD)/rand_%/prog.S $(PROG_COMMON) dv/progs/link.ld
	$(PROG_CC) $(PROG_CFLAGS) dv/tests/cases/common/start.S $< -o $@

# Second builds of kernel programs that flush the micro-op cache in every
# pass, named flush_PROFILE_SEED
$(PROG_BUILD)/flush_%/prog.S: dv/progs/gen_prog.py
	@mkdir -p $(@D)
	python3 dv/progs/gen_prog.py --profile $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*)) \
	  --flush-every-pass -o $@

$(PROG_BUILD)/flush_%/prog.elf: $(PROG_BUILD)/flush_%/prog.S $(PROG_COMMON) dv/progs/link.ld
	$(PROG_CC) $(PROG_CFLAGS) dv/tests/cases/common/start.S $< -o $@

# The ISA simulator's step count runs out at the default limit before these
# programs end.
$(PROG_BUILD)/flush_%/spike.log: SPIKE_LIMIT := 20000000
$(PROG_BUILD)/mispredict_decode/spike.log: SPIKE_LIMIT := 20000000

# bytes from 0x80000000, one address a byte, with @ jumps over gaps
$(PROG_BUILD)/%/image.hex: $(PROG_BUILD)/%/prog.elf
	$(RISCV_PREFIX)objcopy -O verilog --verilog-data-width=1 --change-addresses=-0x80000000 $< $@

$(PROG_BUILD)/%/symbols.txt: $(PROG_BUILD)/%/prog.elf
	$(RISCV_PREFIX)nm -n $< > $@

$(PROG_BUILD)/%/spike.log: $(PROG_BUILD)/%/prog.elf
	$(SPIKE) $(SPIKE_FLAGS) --instructions=$(SPIKE_LIMIT) --log=$@ $< > $(@D)/spike.out 2>&1

$(PROG_BUILD)/%/trace.txt: $(PROG_BUILD)/%/spike.log $(PROG_BUILD)/%/prog.elf $(PROG_BUILD)/%/symbols.txt \
                          dv/progs/spike_trace.py
	python3 dv/progs/spike_trace.py --nm $(RISCV_PREFIX)nm $< $(@D)/prog.elf $@

# intermediate files stay for the testbench and for debugging
.SECONDARY: $(foreach name,$(PROG_NAMES),$(addprefix $(PROG_BUILD)/$(name)/,prog.elf spike.log symbols.txt)) \
            $(foreach name,$(PROG_RANDOM),$(PROG_BUILD)/$(name)/prog.S)

# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------

DECODE_ELF     := $(PROG_BUILD)/decode/isa_all.elf
DECODE_VECTORS := $(PROG_BUILD)/decode/vectors.txt

$(DECODE_ELF): dv/tests/cases/decode/isa_all.S
	@mkdir -p $(@D)
	$(PROG_CC) -march=rv64gc -mabi=lp64d -nostdlib -nostartfiles -Wl,-Ttext=0x80000000 $< -o $@

$(DECODE_VECTORS): $(DECODE_ELF) dv/ref/decode_vectors.py
	python3 dv/ref/decode_vectors.py --prefix $(RISCV_PREFIX) $< $@

$(eval $(call gz_sim_test,ref_decode,dv/ref/tb_gz_ref_decode.f,tb_gz_ref_decode,1,+vectors=$(ROOT)/$(DECODE_VECTORS)))
$(TEST_DIR)/ref_decode/result: $(DECODE_VECTORS)
