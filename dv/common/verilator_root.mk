# =============================================================================
# verilator_root.mk: compile rules that replace those of a bench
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

# =============================================================================
# Run-time library
# =============================================================================
# The objects of Verilator's run-time library come out the same for every
# bench compiled with the same command, so each is compiled once into a
# folder of VL_RUNTIME_DIR named by a hash of that command and of the
# library's source and configuration, and copied from there. Two benches
# that start together may both compile an object, and the rename keeps
# either copy whole.
VL_RUNTIME_CMD = $(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS)

ifneq ($(VL_RUNTIME_DIR),)
$(VK_GLOBAL_OBJS): %.o: %.cpp
	@key=$$( { echo '$(VL_RUNTIME_CMD)'; cat $< $(VERILATOR_ROOT)/include/verilated_config.h; } \
	  | md5sum | cut -c1-16) && folder=$(VL_RUNTIME_DIR)/$$key && \
	if [ ! -f $$folder/$@ ]; then \
	  mkdir -p $$folder && \
	  echo "$(VL_RUNTIME_CMD) -c -o $$folder/$@ $<" && \
	  $(VL_RUNTIME_CMD) -c -o $$folder/$@.$$$$.tmp $< && \
	  mv -f $$folder/$@.$$$$.tmp $$folder/$@ && rm -f $$folder/$@.$$$$.d; \
	fi && cp $$folder/$@ $@
endif
