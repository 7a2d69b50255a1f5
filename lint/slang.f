// Extra and pedantic warnings, each an error. Unused signals are left to
// Verilator, which follows the unused_ naming rule for signals kept unread
// on purpose.
-Wextra
-Wpedantic
-Werror
// The port unit does not use the port time unit's time_valid yet, and this
// check cannot be waived for one instance. Remove it once time_valid is wired.
-Wno-unconnected-output-port
