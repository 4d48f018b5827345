/* Built only as a program, because the testbench compiles every C file here. */
#ifdef LBVM_MAIN
#include "lbvm_case.h"

int main(int argc, char **argv)
{
  return lbvm_case_main(argc, argv, 1);
}
#endif
