# =============================================================================
# verilator_root.mk: first root file of a bench compiled as a slow file
# =============================================================================
# Read after the makefile that Verilator writes for a bench. The first root
# file holds the initial process of the bench, with every test task inlined
# (over 170,000 lines in tb_top), and gcc took about 14 minutes of CPU time
# for it with optimization and one minute without. The file is therefore
# compiled as the slow files are. The slice and the scoreboard are
# evaluated from the other files. Where the file is part of an output
# group, this rule does not apply and the group is compiled as before.
# The recipe replaces the one of the fast files, and make warns about that.

$(VM_PREFIX)___024root__0.o: $(VM_PREFIX)___024root__0.cpp $(VK_PCH_H).slow.gch
	$(OBJCACHE) $(CXX) $(OPT_SLOW) $(CXXFLAGS) $(CPPFLAGS) $(VK_PCH_I_SLOW) -c $<
