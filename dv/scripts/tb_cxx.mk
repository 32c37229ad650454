# =============================================================================
# tb_cxx.mk : compiler settings of the Verilator testbench build
# =============================================================================

# Model classes
# The classes of the design are built at -O1 in place of Verilator's -Os,
# which compiled them in twice the time and left the wide-word helpers out of
# line, so the suite ran about 30% slower. -O2 compiled slower than -Os.
OPT_FAST := -O1

# The top-level tests are inlined into the testbench's initial coroutines, of
# up to 130,000 lines each. With optimization on the compiler had not finished
# them after ten minutes, and they run little, so the files that hold one of
# over 20,000 lines are built at -O0. They read the plain header, because the
# compiler refuses a precompiled header built at another optimization level.
# The slow-path classes and the run-time library keep Verilator's settings.
TB_INITIAL_OBJS := $(patsubst %.cpp,%.o,$(shell awk ' \
  /^VlCoroutine [A-Za-z0-9_]*___eval_initial__/ { start = FNR; open = 1 } \
  open && /^}/ { if (FNR - start > 20000) print FILENAME; open = 0 }' $(VM_PREFIX)*.cpp | sort -u))

$(TB_INITIAL_OBJS): private OPT_FAST := -O0
$(TB_INITIAL_OBJS): private VK_PCH_I_FAST :=
