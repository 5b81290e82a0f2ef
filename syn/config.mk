RSD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RSD_NUM_BANKS ?= 16
RSD_QUEUE_DEPTH ?= 8
RSD_TOP ?= rsd_hbmc
RSD_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export PLATFORM = asap7
export DESIGN_NAME = $(RSD_TOP)
export DESIGN_NICKNAME = $(RSD_TOP)

# SOURCES
# The RAM wrapper maps its arrays onto the fakeregfile macros under RSD_ASAP7_RAM.
# The macro models give slang the macro ports, and the flow blackboxes them in favour of the liberty view.
export VERILOG_FILES = $(addprefix $(RSD_ROOT)/,$(shell grep -E '\.v$$' $(RSD_ROOT)/rtl/rsd_hbmc.f)) \
  $(foreach macro,$(RSD_MACROS),$(RSD_ROOT)/dv/models/$(macro).v)
export VERILOG_INCLUDE_DIRS = $(RSD_ROOT)/rtl/include
export VERILOG_DEFINES = -D RSD_ASAP7_RAM
# A layout of one part of rsd_axi passes the parameters that rsd_axi gives that part.
RSD_TOP_PARAMS ?= NUM_BANKS $(RSD_NUM_BANKS) QUEUE_DEPTH $(RSD_QUEUE_DEPTH)
export VERILOG_TOP_PARAMS = $(RSD_TOP_PARAMS)
export SDC_FILE = $(RSD_ROOT)/syn/rsd_hbmc.sdc

# SYNTHESIS
# Without -noabc the adders become slow ripple chains. The adder map is left
# empty for the same reason.
export SYNTH_HDL_FRONTEND = slang
# The hazard and age matrices of the queues unroll past slang's default limit of 4,000 at depth 32.
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_ARGS = -noabc

# ABC maps one kept module at a time. A flat pseudo-channel at full size did not
# finish its mapping in two and a half hours.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000
export ADDER_MAP_FILE :=
# The speed script of ABC maps the select trees of rsd_axi_rob into chains of wide OR gates. After
# floorplan at 48 banks and depth 32 they missed the port budget by 47.6 ps, and with the area
# script, which maps them into two-input NAND and NOR gates, they kept 40.0 ps.
export ABC_AREA = $(if $(filter $(RSD_TOP),rsd_axi_rob),1,0)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(RSD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RSD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export PRE_FLOORPLAN_TCL = $(RSD_ROOT)/syn/pre_floorplan.tcl
# rsd_sched at 40 percent leaves 47 overflows after global routing at 16 banks and depth 8, and at 35 percent
# detailed routing still had 12,412 violations after three iterations, so its core is planned at 30 percent.
# The two flops of rsd_rst_sync at 40 percent get rows of 28 sites, and one flop with asynchronous reset
# (26 sites) and the two tap cells do not fit in a row (DPL-0036). At 10 percent a row holds 56 sites.
# rsd_rq with its data buffers at 40 percent could not legalize the hold buffers of clock-tree synthesis
# (DPL-0036), and rsd_rq_buf alone at 40 percent fails the power grid between its macros (PDN-0179), so
# both parts take 30.
RSD_RQ_TOPS := rsd_rq rsd_rq_buf
export CORE_UTILIZATION = $(if $(filter $(RSD_TOP),rsd_sched $(RSD_RQ_TOPS)),30,$(if $(filter $(RSD_TOP),rsd_rst_sync),10,40))
# The AR queue holds one 128x64 register file (8.4 by 33.6 um) beside about
# 1,200 cells, so a square core at 40 percent is lower than the macro and its
# halos (MPL-0006). A core twice as high as wide takes the macro at the same
# utilization.
export CORE_ASPECT_RATIO = $(if $(filter $(RSD_TOP),rsd_axi_fifo),2,1)
export PLACE_DENSITY = 0.55
# The IO placer put the clock of rsd_rq in a corner, about 100 ps of wire from
# the root of its tree at the slow corner, so the clock pin of rsd_rq and its
# data buffers is placed by hand.
export IO_CONSTRAINTS = $(if $(filter $(RSD_TOP),$(RSD_RQ_TOPS)),$(RSD_ROOT)/syn/clock_pin.tcl,)

# ROUTING
# The data buffer macros block M1 to M4, so a horizontal wire over them has
# only M6. Global routing of rsd_rq with its buffers at M7 ended with about
# 4,700 congested gcells beside and over the macros, so rsd_rq and its data
# buffers also route on M8 and M9.
export MAX_ROUTING_LAYER = $(if $(filter $(RSD_TOP),$(RSD_RQ_TOPS)),M9,M7)

# CLOCK TREE
# A tree of BUFx16f reached the flops and macros of rsd_rq with its buffers about
# 40 ps sooner than one of BUFx24 at the slow corner, and each of those
# picoseconds is hold padding on the input paths.
export CTS_BUF_LIST = $(if $(filter $(RSD_TOP),$(RSD_RQ_TOPS)),BUFx16f_ASAP7_75t_R,)

# Every input of rsd_axi_rdrain has its minimum delay from the ideal clock, so
# each picosecond of insertion delay at its 4,229 sinks costs hold buffers on
# the read-data paths. Sink clusters of up to 30 cut the tree from 263 to 162
# buffers and the worst sink latency at WC from 289 to 254 ps, and clock-tree
# synthesis then adds about 1,100 fewer hold buffers.
export CTS_CLUSTER_SIZE = $(if $(filter $(RSD_TOP),rsd_axi_rdrain),30,)
export CTS_CLUSTER_DIAMETER = $(if $(filter $(RSD_TOP),rsd_axi_rdrain),60,)

# TIMING REPAIR
# Hold is repaired with 20 ps to spare where the top holds macros, because
# routing adds a few picoseconds to the clock of the macros after the repair.
# A top without macros takes 10 ps, which still covers the 5 ps that routing
# took off the hold slack of rsd_rmw. At the fast corner a flop that feeds
# itself through one mux misses the 50 ps uncertainty by 1 to 3 ps, and one
# BUFx2 (14 ps) puts it 10 ps clear. At 20 ps it needs two, and the table
# flops of rsd_init then take more buffers than the repair may add (a fifth of
# the cells). The AR queue of rsd_axi holds a macro and the AW queue does not,
# but both are rsd_axi_fifo, so both take 20 ps.
RSD_MACRO_TOPS := rsd_hbmc rsd_pc rsd_axi rsd_rq_buf rsd_axi_fifo
export HOLD_SLACK_MARGIN = $(if $(filter $(RSD_TOP),$(RSD_MACRO_TOPS)),20,10)
# The setup repair of rsd_axi_rob works to 50 ps of slack. Stopped at zero, it left the pick
# outputs 1.6 ps clear after global routing, with the wires of detailed routing still to come.
# The hold buffers of rsd_rq_buf on the read-data inputs also sit on the slower return-tag paths into the
# same macro pins. With the setup repair at zero, global routing left those paths 52.9 ps short. At 100 ps
# the hold repair keeps that headroom, and global routing ended at +98.0 ps.
export SETUP_SLACK_MARGIN = $(if $(filter $(RSD_TOP),rsd_axi_rob),50,$(if $(filter $(RSD_TOP),rsd_rq_buf),100,0))
# The repair may add buffers up to this share of the instance count, where the
# flow leaves it at the tool's 20 percent (syn/repair_buffers.tcl).
export RSD_MAX_BUFFER_PERCENT ?= 50
# rsd_rq with its data buffers had about 10,600 failing hold endpoints after
# clock-tree synthesis, more than the 10,000 passes that the repair makes by
# default. Its two parts have fewer and keep the higher bound.
export RSD_REPAIR_MAX_PASSES = $(if $(filter $(RSD_TOP),$(RSD_RQ_TOPS)),50000,)
# The 2,048 read-data inputs of rsd_axi_rdrain reach their output-buffer flops
# through a mux or two and miss hold by up to 150 ps once the clock tree is
# built, and the inputs of rsd_rq need up to 350 ps each. The platform keeps
# every xp cell out of the flow, the hold buffers included, because the
# weakest cells once had poor pin access. HB4xp67 has its pins laid out like
# BUFx2 and delays about three times as much for 40 percent more area. So the
# hold repair of these tops may use it, and the rest of the flow keeps the
# platform list.
export RSD_HOLD_BUFFER_CELLS = $(if $(filter $(RSD_TOP),rsd_axi_rdrain $(RSD_RQ_TOPS)),HB4xp67_ASAP7_75t_R,)
export PRE_CTS_TCL ?= $(RSD_ROOT)/syn/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL ?= $(RSD_ROOT)/syn/repair_buffers.tcl
