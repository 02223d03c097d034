// no invariant: every register is one for both copies, so only the pick
// differs, and its extra loop pass compares the candidate with an index
// that no antenna has
