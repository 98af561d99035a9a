// ============================================================================
// sva.f : design files with the bound formal checkers
// ============================================================================
-f rtl/macros/macros.f
-f rtl/rtl.f
-f dv/formal/bind.f
