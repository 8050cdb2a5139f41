# A fast file above 4 MB is compiled like the slow files, because gcc takes many minutes for it
# above -O0 and refuses a header precompiled at another -O level. The testbench's files stay under
# 1.5 MB since its run tasks are functions of their own.
BIG_CPP := $(filter-out %Slow.cpp,$(shell find . -maxdepth 1 -name '*.cpp' -size +4096k))
BIG_FAST := $(patsubst ./%.cpp,%.o,$(BIG_CPP))
$(BIG_FAST): override OPT_FAST := $(OPT_SLOW)
$(BIG_FAST): override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(BIG_FAST): $(VK_PCH_H).slow.gch
