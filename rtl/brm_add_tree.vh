// Levels of four-input adders that reduce a number of inputs to one sum

function integer brm_add_tree_levels;
  input integer inputs;
  integer reach;
  begin
    brm_add_tree_levels = 0;
    for (reach = 1; reach < inputs; reach = reach * 4) begin
      brm_add_tree_levels = brm_add_tree_levels + 1;
    end
  end
endfunction
