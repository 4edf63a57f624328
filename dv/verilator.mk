OPT_FAST ?= -O2
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O2
OBJCACHE ?=

SPLIT_FLAGS := --output-split 20000 --output-split-cfuncs 5000

# Under a parent make the C++ compile takes its job slots from the parent
CXX_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
CXX_VARS = OPT_FAST="$(OPT_FAST)" OPT_SLOW="$(OPT_SLOW)" OPT_GLOBAL="$(OPT_GLOBAL)" OBJCACHE="$(OBJCACHE)"
