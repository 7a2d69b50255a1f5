// Extra and pedantic warnings, each an error. Unused signals are left to
// Verilator, which follows the unused_ naming rule for signals kept unread
// on purpose.
-Wextra
-Wpedantic
-Werror
