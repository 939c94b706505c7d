// Carries the reset of a module that drives a RAM wrapper to the wrapper's checker, which reads it
// as u_ram_driver_reset.rst from the nearest enclosing module that has this instance. Each unit's
// checker file binds it into the unit's modules that drive a wrapper.
module abd_ram_driver_reset (
    input logic rst
);
endmodule
