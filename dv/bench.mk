# Verilated bench compile options

OPT_FAST   := -O2
OPT_GLOBAL := -O2
OPT_SLOW   := -O0

# Compile the testbench's module, package and class code at -O0 where the
# design is a class of its own. Its test tasks become one coroutine of tens of
# thousands of lines, which GCC takes about half an hour to optimize. These
# objects use the -O0 precompiled header, because GCC refuses a header built
# at another optimization level.
ifneq ($(filter $(VM_PREFIX)_wp_top__%,$(VM_CLASSES_FAST)),)
BENCH_OBJS := $(addsuffix .o,$(filter $(VM_PREFIX)_tb_% $(VM_PREFIX)_std%,$(VM_CLASSES_FAST)))
$(BENCH_OBJS): $(VK_PCH_H).slow.gch
$(BENCH_OBJS): private OPT_FAST := $(OPT_SLOW)
$(BENCH_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
endif
