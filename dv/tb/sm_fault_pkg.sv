// ============================================================================
// sm_fault_pkg.sv : fault descriptors shared by memory and reference models
// ============================================================================
// Both the fault-injecting macro model and the reference model implement
// these semantics independently; the rules below are the contract.
//
// Cells are (address, physical bit) with address the macro pin address and
// bit 0 .. width (the spare column is bit `width`).
//
// - FK_SAF     victim stuck at value; writes never change it
// - FK_TF      victim cannot make the transition to value (up: to 1)
// - FK_AF      every access to address addr goes to address aggr_addr
//              instead (reads and writes, whole word); bit fields unused
// - FK_CFIN    a write that makes aggressor bit rise (value=1) or fall
//              (value=0) inverts the victim bit
// - FK_CFID    the same trigger forces the victim bit to value2
// - FK_DRF     victim holding value loses it (becomes ~value) once it has
//              not been written for at least delay cycles. With delay above
//              every access gap inside the elements and below a pause, only
//              the first read element after a pause finds it, on any bit
//              of the word, check bits included (sm_ref_pkg's
//              retention_elements).
// - FK_B_AF    port B's decoder: every port-B access to addr goes to
//              aggr_addr instead; port A is not affected
// - FK_B_RD    port B's sense path: bit bit_idx of every port-B read shows
//              value, whatever the cell holds; addr unused
// - FK_B_WD    port B's write driver: a port-B write with bit bit_idx in its
//              mask stores value there; addr unused
//
// The port faults exist only on two-port macros.
//
// Write order inside one macro write: the masked bits are stored first
// (SAF and TF applied per bit), then coupling effects of every aggressor bit
// that changed in this write are applied in list order, so a victim in the
// same word ends with the coupled value. A bit outside the write mask does
// not transition. Reads have no side effects. Only writes trigger coupling.
package sm_fault_pkg;

  typedef enum int {
    FK_SAF  = 0,
    FK_TF   = 1,
    FK_AF   = 2,
    FK_CFIN = 3,
    FK_CFID = 4,
    FK_DRF  = 5,
    FK_B_AF = 6,
    FK_B_RD = 7,
    FK_B_WD = 8
  } fault_kind_e;

  typedef struct {
    fault_kind_e kind;
    int          slot;
    int          addr;        // victim address
    int          bit_idx;     // victim bit
    int          aggr_addr;   // aggressor address (FK_AF: target address)
    int          aggr_bit;    // aggressor bit
    bit          value;       // SAF value, TF target, CF trigger edge, DRF lost value
    bit          value2;      // CFID forced value
    int          delay;       // DRF cycles without a write
  } fault_t;

  function automatic string fault_name(fault_t f);
    return $sformatf("%s slot%0d a%0d b%0d aggr a%0d b%0d v%0d v2%0d d%0d",
                     f.kind.name(), f.slot, f.addr, f.bit_idx, f.aggr_addr,
                     f.aggr_bit, f.value, f.value2, f.delay);
  endfunction

endpackage
