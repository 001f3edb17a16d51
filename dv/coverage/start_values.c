// Clock low and reset high before the model's first evaluation
#include <stdio.h>
#include <stdlib.h>

#include "vpi_user.h"

// A random start draws the top ports too. A clock that starts high would
// give the checkers a rising edge before the testbench drives rst, and they
// would judge random state. We set both ports when the simulator loads its
// users, which is before the first evaluation.
static void drive(vpiHandle module, const char *name, int value) {
  vpiHandle port = vpi_handle_by_name((PLI_BYTE8 *)name, module);
  if (port == NULL) {
    fprintf(stderr, "start_values: no port %s\n", name);
    exit(1);
  }
  s_vpi_value word = {.format = vpiIntVal};
  word.value.integer = value;
  vpi_put_value(port, &word, NULL, vpiNoDelay);
}

void akt_start_values(void) {
  vpiHandle modules = vpi_iterate(vpiModule, NULL);
  vpiHandle module;
  if (modules == NULL) {
    fprintf(stderr, "start_values: no top module\n");
    exit(1);
  }
  while ((module = vpi_scan(modules)) != NULL) {
    drive(module, "clk", 0);
    drive(module, "rst", 1);
  }
}
