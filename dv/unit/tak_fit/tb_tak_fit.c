/* Build folder of the fitter testbench, as given to the test runner */
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

const char *tb_fit_build_dir(void)
{
  const char *dir = getenv("BUILD_DIR");
  return (dir && *dir) ? dir : "build";
}

#ifdef __cplusplus
}
#endif
