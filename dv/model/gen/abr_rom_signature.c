#include <stdio.h>

#include "abr_romcam_model.h"

/* Prints the testbench include of the expected ROM signatures */
int main(void) {
  abr_rc_write_signature_svh(stdout);
  return 0;
}
