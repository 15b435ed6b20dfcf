// Merge tree reference output

package tb_tree_ref;
  import tb_tree_pkg::*;

  // Pair order, tile first in run formation, entry index last for stability
  function automatic bit precedes(entry_t a, entry_t b);
    return {a.tile, a.key, a.run, a.index} < {b.tile, b.key, b.run, b.index};
  endfunction

  // Stable bottom-up merge sort of the expected list
  function automatic void sort_expected();
    entry_t buffer[];
    int n = expected.size();
    buffer = new[n];
    for (int width = 1; width < n; width *= 2) begin
      for (int low = 0; low < n; low += 2 * width) begin
        int middle = (low + width < n) ? low + width : n;
        int high = (low + 2 * width < n) ? low + 2 * width : n;
        int i = low;
        int j = middle;
        int k = low;
        while (i < middle && j < high) begin
          if (precedes(expected[j], expected[i])) buffer[k++] = expected[j++];
          else buffer[k++] = expected[i++];
        end
        while (i < middle) buffer[k++] = expected[i++];
        while (j < high) buffer[k++] = expected[j++];
      end
      for (int i = 0; i < n; i++) expected[i] = buffer[i];
    end
  endfunction

  // Build the expected root stream from the job image
  function automatic void build_expected();
    expected.delete();
    foreach (entries[i]) expected.push_back(entries[i]);
    sort_expected();
    foreach (expected[i]) begin
      expected[i].eot = local_mode && (i + 1 == expected.size() || expected[i+1].tile != expected[i].tile);
    end
  endfunction

  // Independent check that the sorted list is a permutation in pair order
  function automatic int self_check();
    int bad = 0;
    int seen[MAX_RUNS];
    foreach (seen[r]) seen[r] = 0;
    foreach (expected[i]) begin
      int r = int'(expected[i].run);
      if (expected[i].index != 32'(seen[r])) bad++;
      seen[r]++;
      if (i > 0 && precedes(expected[i], expected[i-1])) bad++;
    end
    for (int r = 0; r < MAX_RUNS; r++) if (seen[r] != run_len[r]) bad++;
    return bad;
  endfunction

endpackage
