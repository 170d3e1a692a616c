# Read after the model's own makefile. A generated file over 8 MB holds one function that the
# compiler takes most of an hour to optimise, so it is compiled at -O0 and the rest of the model at
# OPT_FAST. The precompiled header is built at OPT_FAST, so that file includes the header as text.
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '$(VM_PREFIX)*.cpp' -size +8M))

ifneq ($(LARGE_OBJS),)
$(LARGE_OBJS): private override OPT_FAST := -O0
$(LARGE_OBJS): $(VM_PREFIX)__pch.h.fast

$(VM_PREFIX)__pch.h.fast:
	echo '#include "$(VM_PREFIX)__pch.h"' > $@
endif
