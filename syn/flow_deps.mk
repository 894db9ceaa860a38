# Read after the OpenROAD flow's Makefile by make pnr. The flow copies
# 2_1_floorplan.sdc and 5_1_grt.sdc to the stage results but gives no rule for
# either file, which its floorplan and global-route steps write beside their
# databases, so make stops at once when it is asked for a later step by file
# name. These rules name the step that writes each file.
$(RESULTS_DIR)/2_1_floorplan.sdc: $(RESULTS_DIR)/2_1_floorplan.odb ;
$(RESULTS_DIR)/5_1_grt.sdc: $(RESULTS_DIR)/5_1_grt.odb ;
