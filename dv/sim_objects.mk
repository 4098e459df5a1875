# TESTBENCH PROCESSES
# Read after the model's own makefile. Every initial block of a testbench is a coroutine, and those
# of the top-level tests fill files of up to 35 MB that take many times longer to compile with
# optimization than they save. Objects holding a coroutine compile with OPT_SLOW against the slow
# precompiled header, and the rest of the model with OPT_FAST. gcc will not use a precompiled header
# built at another -O level, and the build then fails on the missing header.
TEST_OBJECTS := $(filter $(VK_OBJS_FAST), \
	$(patsubst %.cpp,%.o,$(shell grep -l -F 'VlCoroutine ' $(addsuffix .cpp,$(VM_FAST)))))

$(TEST_OBJECTS): override private OPT_FAST = $(OPT_SLOW)
$(TEST_OBJECTS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TEST_OBJECTS): $(VK_PCH_H).slow.gch
