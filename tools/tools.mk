# team tool invocations; everything outside tools/ speaks of synthesis and the simulator

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab

# synthesis read-through: no latch, loop, undriven or multiply driven net
elab:
	$(GATESYN) lint --top bfs_top --rules chip --no-latches -f rtl/bfs_top.f
