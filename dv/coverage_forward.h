// Forward declaration of the top-level testbench's interface class.
// The generated classes of the testbench package name it before it is
// declared once the testbench has covergroups, so every coverage build
// includes this header first.
class Vtb_gld_tb_if;
