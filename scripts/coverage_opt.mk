# Extra rules for the coverage models' makefiles, read after the one that Verilator writes

# The test program (the first file of the root module, which holds the bench's initial block, and
# the test classes of the tests packages) is compiled without optimization. Each of its files holds
# one long coroutine, which takes many minutes at -O1.
test_program_objects := $(foreach object,$(VK_OBJS_FAST),$(if $(or \
  $(findstring ___024root__0.o,$(object)),$(findstring _tests_pkg_,$(object))),$(object)))

# The precompiled header is built with the other files' options, and the compiler refuses it under
# another optimization level, so these files read the plain header
$(test_program_objects): override OPT_FAST := -O0
$(test_program_objects): override VK_PCH_I_FAST :=
