// =============================================================================
// tests_slide.svh : anchor sliding and overflow store tests
// =============================================================================

// -----------------------------------------------------------------------------
// Overflow full in the errors test
// -----------------------------------------------------------------------------
// The store is empty here, so 256 asks beyond the window fill it and the next
// one is lost. The book is cleared afterwards to free the store again.
function automatic void overflow_full_row(int book);
  int p = base_price(book) + 7;
  for (int i = 0; i <= OvfEntries; i++) directed.add(book, 1, order_id(book, 2000 + i), p + 4500 + 3 * i, 5);
  directed.add(book, 1, order_id(book, 1999), p + 1, 5);
  directed.clear(book);
  directed.add(book, 0, order_id(book, 1998), p - 10, 5);
endfunction
